// Timing tracking cases, included in tb_top

  // Case settings
  real mean_limit = 0.02;
  real stop_mean = 0.1;
  int dd_bias = 64;
  int bias_inst = 0;
  int bias_blocks = 6;
  int burst_line = 1;
  int burst_pilot = 6;
  real burst_shift = 0.0;
  real burst_echo = 1.0;
  real burst_sigma = 0.0;
  bit burst_phase_check;

  initial begin
    void'($value$plusargs("mean_limit=%f", mean_limit));
    void'($value$plusargs("stop_mean=%f", stop_mean));
    void'($value$plusargs("dd_bias=%d", dd_bias));
    void'($value$plusargs("bias_inst=%d", bias_inst));
    void'($value$plusargs("bias_blocks=%d", bias_blocks));
    void'($value$plusargs("burst_line=%d", burst_line));
    void'($value$plusargs("burst_pilot=%d", burst_pilot));
    void'($value$plusargs("burst_shift=%f", burst_shift));
    void'($value$plusargs("burst_echo=%f", burst_echo));
    void'($value$plusargs("burst_sigma=%f", burst_sigma));
    burst_phase_check = $test$plusargs("burst_phase_check");
  end

  // Per-block timing error of each receiver
  real block_mean[2][$];
  real block_rms[2][$];
  real track_sq[2];
  longint track_count[2];

  realtime bias_time = -1.0;
  int bias_relinks[2];
  int timing_lock_drops[2];
  int lock_reads[2];
  realtime lock_gap[2];
  bit lock_watch;
  bit burst_words_checked;
