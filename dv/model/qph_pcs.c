/* 64B/65B code */

#include <string.h>

#include "qph_model.h"

int qph_blk65_bit(const qph_blk65_t *blk, int index) {
  if (index == 0) return blk->ctrl & 1;
  return (int)((blk->payload >> (index - 1)) & 1u);
}

void qph_blk65_set_bit(qph_blk65_t *blk, int index, int bit) {
  if (index == 0) {
    blk->ctrl = bit & 1;
    return;
  }
  blk->payload &= ~(1ull << (index - 1));
  blk->payload |= (uint64_t)(bit & 1) << (index - 1);
}

int qph_type_byte(int kind, int lane, int bad) {
  int type = (lane & 7) | ((kind & 7) << 3) | ((bad & 1) << 6);
  int parity = 0;
  int i;
  for (i = 0; i < 7; i++) parity ^= (type >> i) & 1;
  return type | (parity << 7);
}

int qph_blk65_is_idle(const qph_blk65_t *blk) {
  return blk->ctrl == 1 && blk->payload == (uint64_t)qph_type_byte(QPH_CK_IDLE, 0, 0);
}

static void control_block(qph_blk65_t *blk, int kind, int lane, int bad, const int *bytes, int count) {
  int i;
  blk->ctrl = 1;
  blk->payload = (uint64_t)qph_type_byte(kind, lane, bad);
  for (i = 0; i < count; i++) blk->payload |= (uint64_t)(bytes[i] & 0xFF) << (8 + 8 * i);
}

void qph_enc65_init(qph_enc65_t *enc) {
  memset(enc, 0, sizeof(*enc));
  enc->gap = QPH_MIN_GAP_BYTES;
  qph_fifo_init(&enc->queue, sizeof(qph_gmii_t));
}

void qph_enc65_free(qph_enc65_t *enc) { qph_fifo_free(&enc->queue); }

void qph_enc65_push(qph_enc65_t *enc, int data, int en, int er) {
  qph_gmii_t byte;
  byte.data = data & 0xFF;
  byte.en = en & 1;
  byte.er = er & 1;
  qph_fifo_push(&enc->queue, &byte);
}

size_t qph_enc65_queued(const qph_enc65_t *enc) { return qph_fifo_count(&enc->queue); }

static const qph_gmii_t *queue_peek(const qph_fifo_t *fifo) {
  if (!fifo->count) return NULL;
  return (const qph_gmii_t *)(fifo->data + fifo->head * fifo->rec);
}

void qph_enc65_next(qph_enc65_t *enc, qph_blk65_t *blk) {
  qph_gmii_t lanes[8];
  int start = -1, term = -1, error = 0;
  int prev, lane, bytes[8], carry;

  enc->blocks++;

  /* End a frame too short to code with a terminate in lane 0, bad only on an
     error byte or an abort mark of the frame */
  if (enc->pending_term) {
    enc->pending_term = 0;
    control_block(blk, QPH_CK_TERM, 0, enc->pending_bad, NULL, 0);
    enc->gap = QPH_MIN_GAP_BYTES;
    return;
  }

  /* Send idle between frames until a whole group is queued */
  if (qph_fifo_count(&enc->queue) < 8 && !enc->prev_en) {
    control_block(blk, QPH_CK_IDLE, 0, 0, NULL, 0);
    enc->gap = QPH_MIN_GAP_BYTES;
    return;
  }

  /* Fill the group, holding a start back until the gap has its minimum length */
  prev = enc->prev_en;
  for (lane = 0; lane < 8; lane++) {
    const qph_gmii_t *next = queue_peek(&enc->queue);
    if (!next) {
      lanes[lane].data = 0;
      lanes[lane].en = prev;
      lanes[lane].er = prev;
      if (prev) enc->underruns++;
    } else if (next->en && !prev && enc->gap < QPH_MIN_GAP_BYTES) {
      lanes[lane].data = 0;
      lanes[lane].en = 0;
      lanes[lane].er = 0;
    } else {
      qph_fifo_pop(&enc->queue, &lanes[lane]);
    }
    if (lanes[lane].en && !prev && start < 0) start = lane;
    if (!lanes[lane].en && prev && term < 0) term = lane;
    if (lanes[lane].en && lanes[lane].er) error = 1;
    if (lanes[lane].en)
      enc->gap = 0;
    else if (enc->gap < QPH_MIN_GAP_BYTES)
      enc->gap++;
    prev = lanes[lane].en;
  }
  enc->prev_en = prev;

  /* Build the block; a frame too short to code starts bad and ends next block.
     A group inside a frame keeps its data, and its error moves to the terminate
     of the frame, so an error byte never takes the SFD or the head with it.
     An error in the start group marks the start and the terminate. */
  carry = enc->carry;
  enc->carry = 0;
  if (start >= 0 && term >= 0) {
    enc->short_frames++;
    for (lane = start + 1; lane < 8; lane++) bytes[lane - start - 1] = lane < term ? lanes[lane].data : 0;
    control_block(blk, QPH_CK_START, start, 1, bytes, 7 - start);
    enc->pending_term = 1;
    enc->pending_bad = error || lanes[term].er;
  } else if (start >= 0) {
    for (lane = start + 1; lane < 8; lane++) bytes[lane - start - 1] = lanes[lane].data;
    control_block(blk, QPH_CK_START, start, error, bytes, 7 - start);
    enc->carry = error;
  } else if (term >= 0) {
    for (lane = 0; lane < term; lane++) bytes[lane] = lanes[lane].data;
    control_block(blk, QPH_CK_TERM, term, error || carry, bytes, term);
  } else if (prev) {
    enc->carry = carry || error;
    blk->ctrl = 0;
    blk->payload = 0;
    for (lane = 0; lane < 8; lane++) blk->payload |= (uint64_t)(lanes[lane].data & 0xFF) << (8 * lane);
  } else {
    control_block(blk, QPH_CK_IDLE, 0, 0, NULL, 0);
  }
}

void qph_dec65_init(qph_dec65_t *dec) { memset(dec, 0, sizeof(*dec)); }

static void set_lane(qph_gmii_t *out, int data, int dv, int er) {
  out->data = data;
  out->en = dv;
  out->er = er;
}

static void fill(qph_gmii_t out[8], int from, int data, int dv, int er) {
  int lane;
  for (lane = from; lane < 8; lane++) set_lane(&out[lane], data, dv, er);
}

void qph_dec65_apply_fix(int fix, qph_gmii_t prev[8]) {
  if (fix == QPH_DEC65_FIX_MARK) {
    prev[7].er |= prev[7].en;
  } else if (fix == QPH_DEC65_FIX_DROP) {
    set_lane(&prev[7], 0, 0, 0);
    prev[6].er |= prev[6].en;
  }
}

void qph_dec65_block(qph_dec65_t *dec, const qph_blk65_t *blk, int error, qph_gmii_t out[8]) {
  int type = (int)(blk->payload & 0xFF);
  int lane = type & 7;
  int kind = (type >> 3) & 7;
  int bad = (type >> 6) & 1;
  int i;

  dec->blocks++;
  dec->fix = QPH_DEC65_FIX_NONE;

  /* End the open frame at a failed codeword and deliver nothing up to the next start */
  if (error) {
    if (dec->in_frame) dec->fix = QPH_DEC65_FIX_MARK;
    dec->in_frame = 0;
    dec->hunt = 1;
    fill(out, 0, 0, 0, 0);
    return;
  }
  if (dec->hunt) {
    if (blk->ctrl == 1 && kind == QPH_CK_START && type == qph_type_byte(kind, lane, bad)) {
      dec->hunt = 0;
    } else {
      if (!qph_blk65_is_idle(blk)) dec->errors++;
      fill(out, 0, 0, 0, 0);
      return;
    }
  }

  if (blk->ctrl == 0) {
    if (dec->in_frame) {
      for (i = 0; i < 8; i++) set_lane(&out[i], (int)((blk->payload >> (8 * i)) & 0xFF), 1, 0);
    } else {
      dec->errors++;
      fill(out, 0, QPH_GMII_FALSE_CARRIER, 0, 1);
    }
    return;
  }

  /* Handle error blocks and invalid type bytes */
  if (type != qph_type_byte(kind, lane, bad) || kind >= QPH_CK_ERROR) {
    if (kind != QPH_CK_ERROR) dec->errors++;
    if (dec->in_frame)
      fill(out, 0, 0, 1, 1);
    else
      fill(out, 0, QPH_GMII_FALSE_CARRIER, 0, 1);
    return;
  }

  switch (kind) {
    case QPH_CK_IDLE:
      fill(out, 0, 0, 0, 0);
      if (dec->in_frame) {
        dec->errors++;
        dec->fix = QPH_DEC65_FIX_MARK;
        dec->in_frame = 0;
      }
      break;
    case QPH_CK_START:
      /* End the open frame on its last byte, or drop that byte to leave a gap before a start in lane 0 */
      if (dec->in_frame) {
        dec->errors++;
        dec->starts_in_frame++;
        dec->fix = lane == 0 ? QPH_DEC65_FIX_DROP : QPH_DEC65_FIX_MARK;
      }
      fill(out, 0, 0, 0, 0);
      set_lane(&out[lane], QPH_GMII_PREAMBLE, 1, bad);
      for (i = lane + 1; i < 8; i++) set_lane(&out[i], (int)((blk->payload >> (8 * (i - lane))) & 0xFF), 1, bad);
      dec->in_frame = 1;
      break;
    default:
      if (!dec->in_frame) {
        dec->errors++;
        fill(out, 0, QPH_GMII_FALSE_CARRIER, 0, 1);
        break;
      }
      fill(out, 0, 0, 0, 0);
      for (i = 0; i < lane; i++) set_lane(&out[i], (int)((blk->payload >> (8 + 8 * i)) & 0xFF), 1, bad);
      if (lane == 0 && bad) dec->fix = QPH_DEC65_FIX_MARK;
      dec->in_frame = 0;
      break;
  }
}
