// Testbench of the common units: CDC wrappers, reset synchronizer, RAMs
//
// +env=<name> picks the environment; each environment reads its own plusargs
// and raises done when it has finished. Errors are counted in tb_common_pkg.

module tb_common;
  import tb_common_pkg::*;

  string env;
  int unsigned max_us;
  bit en_fifo32, en_fifo64, en_hs, en_hs_wide, en_hs_manual, en_rsync, en_sync, en_ram;
  logic done_fifo32, done_fifo64, done_hs, done_hs_wide, done_hs_manual;
  logic done_rsync, done_sync, done_ram;

  tb_fifo_env #(
      .DEPTH(32)
  ) u_fifo32 (
      .en  (en_fifo32),
      .done(done_fifo32)
  );
  tb_fifo_env #(
      .DEPTH(64)
  ) u_fifo64 (
      .en  (en_fifo64),
      .done(done_fifo64)
  );
  tb_hs_env #(
      .WIDTH(64),
      .AUTO (1'b1)
  ) u_hs (
      .en  (en_hs),
      .done(done_hs)
  );
  tb_hs_env #(
      .WIDTH(2000),
      .AUTO (1'b1)
  ) u_hs_wide (
      .en  (en_hs_wide),
      .done(done_hs_wide)
  );
  tb_hs_env #(
      .WIDTH(24),
      .AUTO (1'b0)
  ) u_hs_manual (
      .en  (en_hs_manual),
      .done(done_hs_manual)
  );
  tb_rsync_env u_rsync (
      .en  (en_rsync),
      .done(done_rsync)
  );
  tb_sync_env u_sync (
      .en  (en_sync),
      .done(done_sync)
  );
  tb_ram_env u_ram (
      .en  (en_ram),
      .done(done_ram)
  );

  initial begin
    if (!$value$plusargs("env=%s", env)) env = "";
    case (env)
      "fifo32": en_fifo32 = 1'b1;
      "fifo64": en_fifo64 = 1'b1;
      "hs": en_hs = 1'b1;
      "hs_wide": en_hs_wide = 1'b1;
      "hs_manual": en_hs_manual = 1'b1;
      "rsync": en_rsync = 1'b1;
      "sync": en_sync = 1'b1;
      "ram": en_ram = 1'b1;
      default: begin
        $display("TEST FAILED: unknown +env=%s", env);
        $finish;
      end
    endcase
    $display("env %s", env);
    // Backstop for every environment; the traffic environments also count cycles
    if (!$value$plusargs("max_us=%d", max_us)) max_us = 20000;
    fork
      begin
        #(longint'(max_us) * 1000000);
        $display("TEST FAILED: watchdog, not finished after %0d us", max_us);
        $finish;
      end
    join_none
    wait (done_fifo32 === 1'b1 || done_fifo64 === 1'b1 || done_hs === 1'b1 ||
          done_hs_wide === 1'b1 || done_hs_manual === 1'b1 || done_rsync === 1'b1 ||
          done_sync === 1'b1 || done_ram === 1'b1);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
