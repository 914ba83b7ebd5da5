// Shared error counting for the common-unit testbench

package tb_common_pkg;

  int unsigned errors = 0;

  function automatic void check(bit cond, string msg);
    if (!cond) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t ps: %s", $time, msg);
    end
  endfunction

  // Random delay in ps with a spread of pulse lengths: shorter than a clock
  // period, a few cycles, or long
  function automatic int unsigned rand_pulse_ps(int unsigned period_ps);
    case ($urandom_range(
        2
    ))
      0: return $urandom_range(period_ps - 1, 50);
      1: return $urandom_range(8 * period_ps, period_ps);
      default: return $urandom_range(200 * period_ps, 8 * period_ps);
    endcase
  endfunction

endpackage
