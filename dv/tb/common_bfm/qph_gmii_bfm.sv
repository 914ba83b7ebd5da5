// GMII client models

// Transmit driver, sends queued frames with their gaps
module qph_gmii_tx_bfm (
    input  logic       clk_i,
    output logic [7:0] txd_o,
    output logic       tx_en_o,
    output logic       tx_er_o
);

  import qph_frame_pkg::*;

  qph_frame queue[$];
  qph_frame current;
  int index;
  int idle_run = 1 << 20;
  bit hold;
  bit start_at_next_edge;
  longint unsigned frames_sent;
  longint unsigned bytes_sent;

  initial begin
    txd_o   = 8'h00;
    tx_en_o = 1'b0;
    tx_er_o = 1'b0;
  end

  function automatic void push(qph_frame frame);
    queue.push_back(frame);
  endfunction

  function automatic int pending();
    return queue.size() + (current != null ? 1 : 0);
  endfunction

  function automatic bit busy();
    return current != null;
  endfunction

  // Bytes of the current frame still to drive
  function automatic int remaining();
    return current != null ? current.bytes.size() - index : 0;
  endfunction

  // Start the next queued frame at the coming edge whatever its gap or the hold
  function automatic void start_next();
    start_at_next_edge = 1'b1;
  endfunction

  always @(posedge clk_i) begin
    if (current == null && queue.size() > 0 && (start_at_next_edge || (!hold && idle_run >= queue[0].gap))) begin
      current = queue.pop_front();
      index = 0;
      current.started = 1'b1;
      current.accepted = 1'b1;
      current.accept_time = $realtime;
      current.start_time = $realtime;
      start_at_next_edge = 1'b0;
    end

    if (current != null) begin
      txd_o <= current.bytes[index];
      tx_en_o <= 1'b1;
      tx_er_o <= index == current.er_index;
      index++;
      bytes_sent++;
      if (index == current.bytes.size()) begin
        current.end_time = $realtime;
        current = null;
        idle_run = 0;
        frames_sent++;
      end
    end else begin
      txd_o <= 8'h00;
      tx_en_o <= 1'b0;
      tx_er_o <= 1'b0;
      if (idle_run < (1 << 20)) idle_run++;
    end
  end

endmodule

// Receive monitor, hands frames and false carrier to a scoreboard
module qph_gmii_rx_bfm (
    input logic       clk_i,
    input logic [7:0] rxd_i,
    input logic       rx_dv_i,
    input logic       rx_er_i
);

  import qph_frame_pkg::*;

  qph_frame_scoreboard scoreboard;
  bit enable;
  byte unsigned bytes[$];
  bit bad;
  bit in_frame;
  bit in_carrier;
  realtime first_time;
  longint unsigned frames_seen;
  longint unsigned other_errors;
  longint unsigned active_cycles;

  always @(posedge clk_i) begin
    if (!enable) begin
      in_frame = 1'b0;
    end else if (rx_dv_i) begin
      if (!in_frame) begin
        in_frame = 1'b1;
        bytes = {};
        bad = 1'b0;
        first_time = $realtime;
      end
      bytes.push_back(rxd_i);
      bad |= rx_er_i;
      active_cycles++;
    end else begin
      if (in_frame) begin
        in_frame = 1'b0;
        frames_seen++;
        if (scoreboard != null) scoreboard.received(bytes, bad, first_time);
      end
      if (rx_er_i && rxd_i == 8'h0E && !in_carrier && scoreboard != null) scoreboard.false_carrier($realtime);
      if (rx_er_i && rxd_i != 8'h0E) other_errors++;
      in_carrier = rx_er_i;
    end
  end

endmodule
