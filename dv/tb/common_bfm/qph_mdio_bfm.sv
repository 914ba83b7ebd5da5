// MDIO station model

module qph_mdio_bfm (
    output logic mdc_o,
    output logic mdio_o,
    output logic mdio_oe_o,
    input  logic mdio_i
);

  import qph_regs_pkg::*;

  // Timing, options and results
  int unsigned high_ps = 40000;
  int unsigned low_ps = 40000;
  int unsigned preamble_len = 32;
  int unsigned errors = 0;
  bit verbose = 1'b0;
  bit last_ack = 1'b0;
  int unsigned frames = 0;

  // One frame at a time runs in the process below; the tasks only hand it
  // their request, which keeps them small wherever a simulator inlines them
  typedef struct {
    bit          is_read;
    logic [4:0]  phy;
    logic [4:0]  regad;
    logic [15:0] data;
    bit          ack;
  } request_t;

  semaphore bus = new(1);
  request_t pending;
  bit start = 1'b0;

  task automatic set_clock(int unsigned high, int unsigned low);
    high_ps = high;
    low_ps  = low;
  endtask

  task automatic transfer(inout request_t request);
    bus.get(1);
    pending = request;
    start   = 1'b1;
    wait (!start);
    request = pending;
    bus.put(1);
  endtask

  task automatic write(logic [4:0] phy, logic [4:0] regad, logic [15:0] data);
    request_t request;
    request = '{is_read: 1'b0, phy: phy, regad: regad, data: data, ack: 1'b0};
    transfer(request);
  endtask

  // Read, recording in last_ack whether the PHY drove the turnaround zero
  task automatic read(input logic [4:0] phy, input logic [4:0] regad, output logic [15:0] data);
    request_t request;
    request = '{is_read: 1'b1, phy: phy, regad: regad, data: '0, ack: 1'b0};
    transfer(request);
    data = request.data;
    last_ack = request.ack;
  endtask

  // Indirect access to the extended map
  task automatic ind_write(logic [4:0] phy, logic [15:0] addr, logic [15:0] data);
    write(phy, C22_IND_ADDR, addr);
    write(phy, C22_IND_DATA, data);
  endtask

  task automatic ind_read(input logic [4:0] phy, input logic [15:0] addr, output logic [15:0] data);
    write(phy, C22_IND_ADDR, addr);
    read(phy, C22_IND_DATA, data);
  endtask

  task automatic ind_write_burst(logic [4:0] phy, logic [15:0] addr, logic [15:0] words[$]);
    write(phy, C22_IND_ADDR, addr);
    foreach (words[i]) write(phy, C22_IND_DATA_INC, words[i]);
  endtask

  task automatic ind_read_burst(input logic [4:0] phy, input logic [15:0] addr, input int count,
                                output logic [15:0] words[$]);
    logic [15:0] data;
    words = {};
    write(phy, C22_IND_ADDR, addr);
    for (int i = 0; i < count; i++) begin
      read(phy, C22_IND_DATA_INC, data);
      words.push_back(data);
    end
  endtask

  // Send one bit or release the line, and take the line just before the
  // rising edge, where the station samples read data
  task automatic bit_time(input bit drive, input bit value, output bit seen);
    mdc_o     = 1'b0;
    mdio_oe_o = drive;
    mdio_o    = drive ? value : 1'b1;
    #(low_ps * 1ps);
    seen  = mdio_i;
    mdc_o = 1'b1;
    #(high_ps * 1ps);
  endtask

  // Run the frames
  initial begin
    mdc_o     = 1'b0;
    mdio_o    = 1'b1;
    mdio_oe_o = 1'b0;
    forever begin
      bit seen;
      bit turn_first;
      logic [31:0] bits;
      wait (start);
      bits = {
        2'b01, pending.is_read ? 2'b10 : 2'b01, pending.phy, pending.regad, 2'b10, pending.data
      };
      for (int i = 0; i < preamble_len; i++) bit_time(1'b1, 1'b1, seen);
      for (int i = 31; i >= 0; i--) begin
        if (!pending.is_read || i > 17) begin
          bit_time(1'b1, bits[i], seen);
        end else begin
          bit_time(1'b0, 1'b1, seen);
          if (i == 17) turn_first = seen;
          if (i == 16) pending.ack = !seen;
          if (i < 16) pending.data[i] = seen;
        end
      end
      if (pending.is_read && !turn_first) begin
        errors++;
        $display("ERROR %0t ps: mdio line driven low in the first turnaround bit", $time);
      end
      mdc_o     = 1'b0;
      mdio_oe_o = 1'b0;
      mdio_o    = 1'b1;
      frames++;
      if (verbose) begin
        $display("%0t ps: mdio %s phy %0d reg 0x%02h data 0x%04h%s", $time,
                 pending.is_read ? "read" : "write", pending.phy, pending.regad, pending.data,
                 pending.is_read && !pending.ack ? " (no answer)" : "");
      end
      start = 1'b0;
    end
  end

endmodule
