// SNR drop into one end under traffic, included in tb_top

  // Case settings
  real drop_snr = -1.0;
  real drop_blocks = 0.75;
  bit drop_relink;

  initial begin
    void'($value$plusargs("drop_snr=%f", drop_snr));
    void'($value$plusargs("drop_blocks=%f", drop_blocks));
    drop_relink = $test$plusargs("drop_relink");
  end

  //--------------------------------------------------------------------------
  // Receive port while every codeword fails
  //--------------------------------------------------------------------------
  bit drop_watch[2];
  realtime drop_quiet_from[2] = '{1.0e30, 1.0e30};
  realtime drop_limit;
  int drop_busy[2];
  realtime drop_busy_first[2] = '{-1.0, -1.0};

  // Count the client cycles with a byte or an error on the port once the cut frame has ended
  for (genvar i = 0; i < 2; i++) begin : g_drop_port
    always @(posedge clk_client[i]) begin
      bit ended;
      ended = (frame_end_time[i] >= 0.0 && $realtime > frame_end_time[i]) || $realtime > drop_quiet_from[i];
      if (drop_watch[i] && ended && rst_client_n[i] && (rx_dv[i] || rx_er[i])) begin
        if (drop_busy[i] == 0) drop_busy_first[i] = $realtime;
        drop_busy[i]++;
      end
    end
  end
