// Decoder counts and link quality of B against the C model, included in tb_top

  // Bounds in rx cycles from the cycle in which B takes the ADC sample of a
  // symbol. The decoder releases a codeword at least 600 cycles after its last
  // symbol leaves the equalizer. It is counted at most 740 cycles after its
  // last sample: 11 in acquisition, 21 in the FFE, 2 in the level-1 detector,
  // at most 700 in the decoder and a few on to the counter. A block start tag
  // leaves the equalizer within 40 cycles of the sample of S1 symbol 0.
  localparam int COUNT_FIRST = 600;
  localparam int COUNT_LAST = 740;
  localparam int TAG_LAST = 40;

  // A statistics write takes effect within 16 tx cycles of the MDC edge of its
  // last bit, and the bank holds values from the microsecond before that
  localparam int WRITE_LAST = 16;
  localparam realtime BANK_AGE = 1.0e6;
  localparam int FAIL_WEIGHT = 32;
  localparam int RING = 512;

  typedef struct {
    realtime last;
    int block;
    int number;
    int fail;
    int count;
  } dec_cw_t;

  bit decoder_check;
  bit decoder_busy;
  bit dec_failures;
  int dec_windows = 3;
  int dec_model;
  longint dec_edges;
  longint dec_base = -1;
  int dec_adc[RING];
  realtime dec_time[RING];
  realtime dec_block_start[$];
  dec_cw_t dec_cws[$];

  initial begin
    decoder_check = $test$plusargs("decoder_check");
    dec_failures = $test$plusargs("dec_failures");
    void'($value$plusargs("dec_windows=%d", dec_windows));
  end

  // Failed codewords show as false carrier between frames and mark the frames around them
  initial begin
    wait (scoreboard[0] != null && scoreboard[1] != null);
    if (dec_failures)
      for (int d = 0; d < 2; d++) begin
        scoreboard[d].bad_is_error = 1'b0;
        scoreboard[d].false_carrier_is_error = 1'b0;
      end
  end

  function automatic realtime dec_period();
    return 2.0 * tx_half[0];
  endfunction

  // Start the model at the first block start of A that the line checker finds.
  // It takes the same ADC words as B, from 16 samples ahead of S1, with the
  // sets that B is loaded with.
  function automatic void dec_start(longint edge_index);
    longint first;
    int fb[16];
    for (longint e = edge_index; e > edge_index - RING + 32 && e > 16; e--) begin
      if (dec_time[e%RING] > line[0].time0 - 0.5 * dec_period() &&
          dec_time[e%RING] < line[0].time0 + 0.5 * dec_period()) begin
        dec_base = e;
        break;
      end
    end
    if (dec_base < 0) begin
      fail("decoder model found no block start of A");
      decoder_check = 1'b0;
      return;
    end
    fb = coef_fb[0];
    dec_model = qph_dpi_rx_create(cw_per_sb, int'(PILOT_AMP_DEFAULT), int'(HDR_AMP_DEFAULT), 16, -1, coef_delay[0],
                                  coef_ffe[0], fb);
    if (dec_model == 0) begin
      fail("decoder model not created");
      decoder_check = 1'b0;
      return;
    end
    dec_block_start.push_back(dec_time[(dec_base+1)%RING]);
    first = dec_base - 16;
    for (longint a = first; a < edge_index - 1; a++) qph_dpi_rx_push(dec_model, dec_adc[a%RING]);
    $display("[tb] %0t: decoder model of B starts at the block of A sent at %0t", $realtime, line[0].time0);
  endfunction

  // Take every codeword that the model has completed, with the time at which
  // B took the sample of its last symbol
  function automatic void dec_pull();
    int block;
    int number;
    int fail_flag;
    int count;
    while (qph_dpi_rx_pull_cw(dec_model, block, number, fail_flag, count)) begin
      dec_cw_t cw;
      cw.last = $realtime - coef_delay[0] * dec_period();
      cw.block = block;
      cw.number = number;
      cw.fail = fail_flag;
      cw.count = count;
      dec_cws.push_back(cw);
    end
  endfunction

  // B takes ADC index e - 1 at tx edge e of A, index 0 being the word that
  // the channel gives after the first DAC word
  always @(posedge clk_tx[0]) begin
    if (decoder_check && line[0] != null) begin
      longint sample;
      sample = dec_edges - 1;
      dec_time[dec_edges%RING] = $realtime;
      if (sample >= 0) dec_adc[sample%RING] = int'($signed(adc[1]));
      if (dec_model == 0 && line[0].locked && line[0].fill < 400 && dec_edges > 400) dec_start(dec_edges);
      if (dec_model != 0) begin
        qph_dpi_rx_push(dec_model, dec_adc[sample%RING]);
        if (sample > dec_base && (sample - dec_base) % block_cycles == 0) dec_block_start.push_back($realtime);
        dec_pull();
      end
      dec_edges++;
    end
  end
