`timescale 1ps / 1ps

module tul_tb_ptp
  import tul_tb_pkg::*;
(
  input  logic        clk_i,
  output logic [47:0] sec_o,
  output logic [29:0] nsec_o,
  output logic [15:0] frac_o
);

  // Time is kept in fifths of 2^-16 ns, so 3.2 ns is exactly 2^20 steps.
  localparam longint UnitsPerNs    = 64'd327680;
  localparam longint UnitsPerCycle = 64'd1048576;
  localparam longint UnitsPerSec   = 64'd1000000000 * UnitsPerNs;
  localparam int     MaxSteps      = 256;
  localparam longint PartsPerMillion = 64'd1000000;

  longint unsigned seconds = 0;
  longint          fine_time = 0;
  bit              running = 1'b1;
  longint unsigned step_cycle [MaxSteps];
  longint          step_ns    [MaxSteps];
  int              step_count = 0;
  longint unsigned change_cycle [MaxSteps];  // change fixed in 2^-16 ns at the ports
  longint          change_frac  [MaxSteps];
  int              change_count = 0;
  int              rate_ppm = 0;
  longint          rate_residue = 0;  // millionths of a unit not yet added

  initial begin
    sec_o  = '0;
    nsec_o = '0;
    frac_o = '0;
  end

  function automatic void normalize();
    while (fine_time >= UnitsPerSec) begin
      fine_time -= UnitsPerSec;
      seconds++;
    end
    while (fine_time < 0) begin
      fine_time += UnitsPerSec;
      seconds--;
    end
  endfunction

  function automatic void set_time(input longint unsigned sec, input int unsigned nsec,
                                   input int unsigned frac);
    seconds = sec;
    fine_time = longint'(nsec) * UnitsPerNs + longint'(frac) * 5;
    if (running) fine_time -= UnitsPerCycle;  // the next negedge adds it back
    normalize();
  endfunction

  function automatic void step_at(input longint unsigned at_cycle, input longint delta_ns);
    if (step_count == MaxSteps) begin
      tb_error("ptp_step_at: too many steps pending");
      return;
    end
    step_cycle[step_count] = at_cycle;
    step_ns[step_count]    = delta_ns;
    step_count++;
  endfunction

  // The inputs of cycle at_cycle differ from those of the cycle before by exactly `frac` units of
  // 2^-16 ns. The next cycles advance from there.
  function automatic void change_at(input longint unsigned at_cycle, input longint frac);
    if (change_count == MaxSteps) begin
      tb_error("ptp_change_at: too many changes pending");
      return;
    end
    change_cycle[change_count] = at_cycle;
    change_frac[change_count]  = frac;
    change_count++;
  endfunction

  function automatic void set_rate(input int ppm);
    rate_ppm = ppm;
    rate_residue = 0;
  endfunction

  function automatic longint unsigned now_ns();
    return seconds * 64'd1000000000 + longint'(nsec_o);
  endfunction

  // DRIVE
  // Values driven at the negedge are those of the next cycle.
  always @(negedge clk_i) begin
    longint unsigned upcoming;
    longint          shown;
    upcoming = tb_now() + 1;
    shown = fine_time / 5;
    if (running) fine_time += UnitsPerCycle;

    // rate offset
    if (running && rate_ppm != 0) begin
      rate_residue += UnitsPerCycle * longint'(rate_ppm);
      fine_time += rate_residue / PartsPerMillion;
      rate_residue = rate_residue % PartsPerMillion;
    end

    for (int s = 0; s < step_count; s++) begin
      if (step_cycle[s] == upcoming) fine_time += step_ns[s] * UnitsPerNs;
    end

    // A change lands on the shown value, so the sub-unit phase restarts at 0.
    for (int s = 0; s < change_count; s++) begin
      if (change_cycle[s] == upcoming) fine_time = (shown + change_frac[s]) * 5;
    end
    normalize();
    sec_o  = seconds[47:0];
    nsec_o = 30'(fine_time / UnitsPerNs);
    frac_o = 16'((fine_time % UnitsPerNs) / 5);
  end

endmodule
