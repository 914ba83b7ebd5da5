// Client resets of A and the frames that the flush loses, included in tb_top

  // Case settings
  string flush_plan = "";
  int flush_resets = 8;
  int flush_hold_min = 8;
  int flush_hold_max = 200;
  int flush_offset;
  bit flush_placed;
  int flush_step = 0;
  int flush_offsets = 1;
  int flush_lead_first = 0;
  int flush_lead_step = 0;
  real flush_traffic_blocks = 1.0;

  initial begin
    void'($value$plusargs("flush_plan=%s", flush_plan));
    void'($value$plusargs("flush_resets=%d", flush_resets));
    void'($value$plusargs("flush_hold_min=%d", flush_hold_min));
    void'($value$plusargs("flush_hold_max=%d", flush_hold_max));
    flush_placed = $value$plusargs("flush_offset=%d", flush_offset);
    void'($value$plusargs("flush_step=%d", flush_step));
    void'($value$plusargs("flush_offsets=%d", flush_offsets));
    void'($value$plusargs("flush_lead_first=%d", flush_lead_first));
    void'($value$plusargs("flush_lead_step=%d", flush_lead_step));
    void'($value$plusargs("flush_traffic_blocks=%f", flush_traffic_blocks));
  end

  // A frame cut by the flush whose start block went on the line this many tx
  // cycles or fewer before its last block may also be counted by the writer.
  // The window runs from three client cycles before the request to at most
  // three tx cycles after the reset, about 16 tx cycles, and the start and
  // the cut can each sit up to one block of the parity part (43 tx cycles)
  // from the block edges that the line shows.
  localparam real TOLERATED_SPAN = 102.0;

  // Lead of the transmit reader over A's DAC word, from the cut that the
  // flush leaves on the line in client_reset_held with the fall 3 symbols
  // into a header sub-block
  localparam int READER_LEAD = 180;

  // One client reset and the counters read after it, with the client port idle
  class flush_point;
    string where = "";
    int line_position = -1;
    int hold_cycles;
    realtime fall = -1.0;
    realtime request;
    realtime flush;
    realtime rise;
    realtime boundary;
    longint frame_drop;
    longint client_cut;
    longint tx_cut;
    longint stat_dropped;
    int marked;
    int offset;
    int lead;
    qph_frame placed[3];
  endclass

  flush_point flush_points[$];
