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
  localparam int     MaxSteps      = 64;

  longint unsigned seconds = 0;
  longint          fine_time = 0;
  bit              running = 1'b1;
  longint unsigned step_cycle [MaxSteps];
  longint          step_ns    [MaxSteps];
  int              step_count = 0;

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

  function automatic longint unsigned now_ns();
    return seconds * 64'd1000000000 + longint'(nsec_o);
  endfunction

  // DRIVE
  // Values driven at the negedge are those of the next cycle.
  always @(negedge clk_i) begin
    longint unsigned upcoming;
    upcoming = tb_now() + 1;
    if (running) fine_time += UnitsPerCycle;
    for (int s = 0; s < step_count; s++) begin
      if (step_cycle[s] == upcoming) fine_time += step_ns[s] * UnitsPerNs;
    end
    normalize();
    sec_o  = seconds[47:0];
    nsec_o = 30'(fine_time / UnitsPerNs);
    frac_o = 16'((fine_time % UnitsPerNs) / 5);
  end

endmodule
