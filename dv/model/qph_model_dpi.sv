// Reference model imports

package qph_model_dpi;

  localparam int HDR_FIELDS = 27;
  localparam int TX_INFO = 8;
  localparam int RX_SYM_REC = 6;
  localparam int RX_POINT_REC = 7;
  localparam int RX_STATS = 9;
  localparam int TIMING_CFG = 30;
  localparam int TIMING_IN = 20;
  localparam int TIMING_OUT = 9;
  localparam int ACQ_IN = 9;
  localparam int ACQ_OUT = 18;
  localparam int ACQ_FLOAT = 3;

  // Receive trace selection for qph_dpi_rx_trace
  localparam int TRACE_SYM = 1;
  localparam int TRACE_POINT = 2;
  localparam int TRACE_BLK = 4;
  localparam int TRACE_HDR = 8;

  // Sequences
  import "DPI-C" function void qph_dpi_lfsr(input int len, input int tap, input int seed, output int bits[]);
  import "DPI-C" function void qph_dpi_s1(output int bits[128]);
  import "DPI-C" function void qph_dpi_s2(output int bits[1664]);

  // Level-1 code and MLCC
  import "DPI-C" function void qph_dpi_bch_encode(input int msg[1668], output int cw[1976]);
  import "DPI-C" function int qph_dpi_bch_decode(input int rx[1976], output int out[1976], output int fail,
                                                 output int count);
  import "DPI-C" function void qph_dpi_mlcc_encode(input int payload[3150], output int sym[988]);
  import "DPI-C" function int qph_dpi_mlcc_decode(input int q[988], output int payload[3150],
                                                  output int hard[1976], output int corrected[1976],
                                                  output int count);
  import "DPI-C" function int qph_dpi_l1_slice(input int q);
  import "DPI-C" function int qph_dpi_l2_detect(input int q0, input int q1, input int u0, input int u1);

  // Precoder and receive numerics
  import "DPI-C" function void qph_dpi_thp(input int v[], input int taps[16], output int x[]);
  import "DPI-C" function int qph_dpi_data_scale(input int x, input int scale);
  import "DPI-C" function int qph_dpi_ffe(input int taps[16], input int window[16]);
  import "DPI-C" function int qph_dpi_fbf(input int z, input int taps[16], input int past[16]);
  import "DPI-C" function int qph_dpi_l2_coord(input int z, input int flip);

  // Sets for a symbol-spaced channel: 0 good, 1 a tap saturated, negative no solution
  import "DPI-C" function int qph_dpi_coef_design(input real h[], input real snr_db, output int delay,
                                                  output int ffe[16], output int fb[16], output real adc_gain);

  // Header
  import "DPI-C" function int qph_dpi_crc16(input int bits[]);
  import "DPI-C" function void qph_dpi_hdr_cw_encode(input int msg[113], output int cw[128]);
  import "DPI-C" function int qph_dpi_hdr_cw_decode(input int rx[128], output int out[128], output int count);
  import "DPI-C" function void qph_dpi_hdr_encode(input int fields[HDR_FIELDS], input int amp,
                                                  output int msg[1582], output int sym[1792]);
  import "DPI-C" function int qph_dpi_hdr_decode(input int sym[1792], output int fields[HDR_FIELDS],
                                                 output int msg[1582], output int fail_mask,
                                                 output int corrected);

  // 64B/65B, a block is {payload[31:0], payload[63:32], ctrl}
  import "DPI-C" function int qph_dpi_enc65_create();
  import "DPI-C" function void qph_dpi_enc65_free(input int handle);
  import "DPI-C" function void qph_dpi_enc65_push(input int handle, input int data, input int en, input int er);
  import "DPI-C" function int qph_dpi_enc65_queued(input int handle);
  import "DPI-C" function void qph_dpi_enc65_next(input int handle, output int blk[3]);
  import "DPI-C" function int qph_dpi_dec65_create();
  import "DPI-C" function void qph_dpi_dec65_free(input int handle);
  import "DPI-C" function void qph_dpi_dec65_block(input int handle, input int blk[3], input int error,
                                                   output int bytes[24]);
  // Change to the last lane of the block before: 0 none, 1 assert rx_er on it, 2 drop it and mark the lane before
  import "DPI-C" function int qph_dpi_dec65_fix(input int handle);
  import "DPI-C" function int qph_dpi_dec65_starts_in_frame(input int handle);

  // Streaming transmitter
  import "DPI-C" function int qph_dpi_tx_create(input int cw_per_sb, input int pilot_amp, input int hdr_amp,
                                                input int data_scale, input int phase65, input int tx_set,
                                                input int taps[16]);
  import "DPI-C" function void qph_dpi_tx_free(input int handle);
  import "DPI-C" function void qph_dpi_tx_push_byte(input int handle, input int data, input int en,
                                                    input int er);
  import "DPI-C" function void qph_dpi_tx_push_block(input int handle, input int blk[3]);
  import "DPI-C" function int qph_dpi_tx_queued(input int handle);
  import "DPI-C" function int qph_dpi_tx_pull(input int handle, output int info[TX_INFO]);
  import "DPI-C" function void qph_dpi_tx_announce(input int handle, input int next_set, input int taps[16],
                                                   input int countdown);
  import "DPI-C" function void qph_dpi_tx_restart(input int handle);
  import "DPI-C" function void qph_dpi_tx_header(input int handle, input int fields[HDR_FIELDS]);
  import "DPI-C" function void qph_dpi_tx_trace_blocks(input int handle, input int enable);
  import "DPI-C" function int qph_dpi_tx_pull_block(input int handle, output int blk[3]);

  // Streaming receiver
  import "DPI-C" function int qph_dpi_rx_create(input int cw_per_sb, input int pilot_amp, input int hdr_amp,
                                                input int start_offset, input int phase65, input int delay,
                                                input int ffe[16], input int fb[16]);
  import "DPI-C" function void qph_dpi_rx_free(input int handle);
  import "DPI-C" function void qph_dpi_rx_push(input int handle, input int adc);
  import "DPI-C" function void qph_dpi_rx_arm(input int handle, input int set, input int delay, input int ffe[16],
                                              input int fb[16]);
  import "DPI-C" function void qph_dpi_rx_trace(input int handle, input int mask);
  import "DPI-C" function int qph_dpi_rx_pull_byte(input int handle, output int data, output int dv,
                                                   output int er);
  import "DPI-C" function int qph_dpi_rx_pull_cw(input int handle, output int block, output int cw_num,
                                                 output int fail, output int count);
  import "DPI-C" function int qph_dpi_rx_pull_sym(input int handle, output int rec[RX_SYM_REC]);
  import "DPI-C" function int qph_dpi_rx_pull_point(input int handle, output int rec[RX_POINT_REC]);
  import "DPI-C" function int qph_dpi_rx_pull_blk(input int handle, output int blk[3], output int error);
  import "DPI-C" function int qph_dpi_rx_pull_hdr(input int handle, output int block, output int valid,
                                                  output int fields[HDR_FIELDS]);
  import "DPI-C" function void qph_dpi_rx_stats(input int handle, output int stats[RX_STATS]);

  // Equalizer adaptation
  localparam int EQA_CFG = 18;
  localparam int EQA_REC = 6;
  localparam int EQA_STATE = 73;

  import "DPI-C" function int qph_dpi_eqa_create(input int pilot_amp, input int hdr_amp);
  import "DPI-C" function void qph_dpi_eqa_free(input int handle);
  import "DPI-C" function void qph_dpi_eqa_reset(input int handle);
  import "DPI-C" function void qph_dpi_eqa_sample(input int handle, input int valid, input int adc,
                                                  input int blk_start, input int kind, input int small_index,
                                                  input int sym);
  import "DPI-C" function void qph_dpi_eqa_decide(input int handle, input int mode, input int restart,
                                                  input int lag, input int psw_next, input int cfg[EQA_CFG],
                                                  input int mgmt_delay, input int mgmt_ffe[16],
                                                  input int mgmt_fb[16]);
  import "DPI-C" function int qph_dpi_eqa_pull(input int handle, output int rec[EQA_REC]);
  import "DPI-C" function void qph_dpi_eqa_state(input int handle, output int st[EQA_STATE]);

  // Timing loop: cfg {gear kp[3], gear ki[3], gear length[2], dd kp, dd ki, dd length, dd shift,
  // pilot in data, lock thresh, unlock thresh, lock count, unlock count, phase load enable, length,
  // offset, main lag, pilot s1, ted offset, pilot clip, s1 kp, s1 ki, dd mean, dd track, dd bias, dd limit}; in {smp valid, smp, tag[4], ffe valid, ffe, tag[4],
  // dd enable, locked, coarse valid, coarse freq, coarse phase, loop hold, freq hold}, a tag being
  // {kind, sb index, small index, sym}; out {freq word, lock, lock lost, gear, ted valid, ted, dd
  // valid, dd, dd offset after the cycle}
  import "DPI-C" function int qph_dpi_timing_create(input int fixed, input int cfg[TIMING_CFG]);
  import "DPI-C" function void qph_dpi_timing_free(input int handle);
  import "DPI-C" function void qph_dpi_timing_config(input int handle, input int cfg[TIMING_CFG]);
  import "DPI-C" function void qph_dpi_timing_reset(input int handle);
  import "DPI-C" function int qph_dpi_timing_cycle(input int handle, input int in[TIMING_IN],
                                                   output int out[TIMING_OUT], output real freq_float);

  // Acquisition: in {reset, adc, restart, thresh, main lag, miss limit, agc enable, gain, agc target};
  // out {smp valid, smp, blk start, kind, sb index, small index, sym, cw, cw sym, gain, coarse valid,
  // coarse freq, locked, s1 hit, s1 miss, s1 lost, peak, coarse phase}; float {gain, coarse phase,
  // coarse freq}
  import "DPI-C" function int qph_dpi_acq_create(input int cw_per_sb, input int fixed);
  import "DPI-C" function void qph_dpi_acq_free(input int handle);
  import "DPI-C" function int qph_dpi_acq_cycle(input int handle, input int in[ACQ_IN], output int out[ACQ_OUT],
                                                output real out_float[ACQ_FLOAT]);

  // Timing reference: pulse positions in symbol periods from the launch of a symbol
  import "DPI-C" function real qph_dpi_timing_reference(input int profile, input int ted_offset);
  import "DPI-C" function real qph_dpi_timing_pilot_mean(input int profile, input real phase);
  import "DPI-C" function real qph_dpi_timing_pulse_max(input int profile);

endpackage
