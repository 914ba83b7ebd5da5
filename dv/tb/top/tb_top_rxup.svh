// Receive path and link state of both ends, included in tb_top

  // Case settings
  int rx_up_bit = 6;
  bit rx_checks;
  bit rx_drop;
  real tx_after = 0.25;
  int partner_relink = -1;
  bit rx_return;
  bit rx_silence;
  bit silence_keep;
  real silence_at = 0.5;
  real tx_lag_a = 0.0;

  initial begin
    void'($value$plusargs("rx_up_bit=%d", rx_up_bit));
    rx_checks = $test$plusargs("rx_checks");
    rx_drop = $test$plusargs("rx_drop");
    rx_return = $test$plusargs("rx_return");
    rx_silence = $test$plusargs("rx_silence");
    silence_keep = $test$plusargs("silence_keep");
    void'($value$plusargs("silence_at=%f", silence_at));
    void'($value$plusargs("tx_lag_a=%f", tx_lag_a));
    void'($value$plusargs("tx_after=%f", tx_after));
    void'($value$plusargs("partner_relink=%h", partner_relink));
  end

  //--------------------------------------------------------------------------
  // LINK_STATUS reads of both ends and the rules of Link up on them
  //--------------------------------------------------------------------------
  typedef struct {
    realtime from;
    realtime to;
    logic [15:0] value;
  } status_read_t;

  status_read_t status_reads[2][$];
  int link_rises[2];
  int up_without_rx[2];
  bit rx_watch;
  int rx_watchers;
  realtime drop_from = -1.0;
  realtime drop_restored = -1.0;
  realtime drop_free_to = -1.0;
  realtime rx_fall[2] = '{-1.0, -1.0};
  realtime mgmt_fall[2] = '{-1.0, -1.0};

  // Return of the receive path after a silence or a reset of one end
  int up_without_phase[2];
  bit traffic_held[2];
  realtime event_from = -1.0;
  realtime event_to = -1.0;
  realtime return_report = 1.0e30;
  longint ebuf_base = -1;

  for (genvar i = 0; i < 2; i++) begin : g_rx_resets
    always @(negedge rst_rx_n[i]) rx_fall[i] = $realtime;
    always @(negedge rst_mgmt_n[i]) mgmt_fall[i] = $realtime;
  end

  // First read of an end that began at or after a time with one bit at a value, -1 if none
  function automatic int first_read(int inst, realtime after, int bit_index, bit value);
    foreach (status_reads[inst][k])
      if (status_reads[inst][k].from >= after && status_reads[inst][k].value[bit_index] == value) return k;
    return -1;
  endfunction

  // Reads of an end that began within a span, and how many of them show one bit set
  function automatic void count_reads(int inst, realtime from, realtime to, int bit_index, output int reads,
                                      output int set);
    reads = 0;
    set = 0;
    foreach (status_reads[inst][k])
      if (status_reads[inst][k].from >= from && status_reads[inst][k].from <= to) begin
        reads++;
        set += int'(status_reads[inst][k].value[bit_index]);
      end
  endfunction

  // Check one LINK_STATUS read against the reads before it. LINK_UP latches
  // low, so a rise is a read with LINK_UP set after one without.
  function automatic void note_status(int inst, realtime from, realtime to, logic [15:0] value);
    status_read_t read;
    int other = 1 - inst;
    bit rose;
    int reads;
    int set;

    read.from = from;
    read.to = to;
    read.value = value;
    rose = value[3] && status_reads[inst].size() > 0 && !status_reads[inst][$].value[3];
    status_reads[inst].push_back(read);
    if (!rx_checks) return;

    // The link needs the own receive path
    if (value[3] && !value[rx_up_bit]) begin
      up_without_rx[inst]++;
      if (up_without_rx[inst] <= 3)
        fail($sformatf("%s LINK_STATUS reads 0x%04h, LINK_UP set with RX_UP (bit %0d) clear", inst_name(inst), value,
                       rx_up_bit));
    end
    // The receive path needs the 65-bit phase
    if (rx_return && (value[3] || value[rx_up_bit]) && !value[5]) begin
      up_without_phase[inst]++;
      if (up_without_phase[inst] <= 3)
        fail($sformatf("%s LINK_STATUS reads 0x%04h, RX_UP or LINK_UP set with PHASE_LOCKED clear", inst_name(inst),
                       value));
    end
    if (!rose) return;
    link_rises[inst]++;
    $display("[rx] %0t: LINK_UP of %s read set after a read without it, LINK_STATUS 0x%04h", $realtime,
             inst_name(inst), value);

    // The partner's header reports its receive path up one to two blocks
    // after it came up, so the partner must have read RX_UP set in the two
    // blocks before the rise
    count_reads(other, to - 2.0 * block_time, to, rx_up_bit, reads, set);
    if (reads == 0)
      $display("[rx] note: %s was not read in the two blocks before the rise", inst_name(other));
    else if (set == 0)
      fail($sformatf("LINK_UP of %s rose with RX_UP of %s clear in all %0d reads of the two blocks before",
                     inst_name(inst), inst_name(other), reads));

    // A partner header with rx_up clear must have arrived after the last tx reset ended
    if (tx_rise[inst] >= 0.0 && tx_rise[inst] < from && !line[other].reported_clear(tx_rise[inst], to))
      fail($sformatf("LINK_UP of %s rose with no header of %s reporting rx_up clear since the tx reset ended at %0t",
                     inst_name(inst), inst_name(other), tx_rise[inst]));
  endfunction

  // Start of the first block of an end after the event whose header reports its receive path up
  function automatic realtime first_report_up(int inst);
    return line[inst].first_set_after(event_to);
  endfunction
