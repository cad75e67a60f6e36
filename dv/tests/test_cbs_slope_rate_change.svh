// IDLE_SLOPE WRITE JUST BEFORE A CHANGE TO 1 GB/S
// Class 5 is CBS at 0.45 of the port rate and sends one 1,500-byte frame at 2.5 Gb/s. While the
// frame is charged, IDLE_SLOPE is written to 0.1 in cycle a and the link rate falls to 1 Gb/s two
// cycles later. The shaper takes the new slope at the end of the charge, but the rate change
// before that loads the new slope's increment at 1 Gb/s from a + 9. The credit is read every few
// cycles, and between two reads in a stretch with one increment and one charge rate it must
// change by exactly their difference for each cycle.
localparam int     SlopeClass = 5;
localparam real    SlopeBefore = 0.45;
localparam real    SlopeAfter = 0.1;
localparam int     SlopeLength = 1500;
localparam longint SlopeWriteOffset = 300;  // cycles after the start of the frame
localparam longint SlopeEdgeCycles = 2;     // left out around every change of the rule in force
localparam int     SlopeReads = 512;

longint slope_read_value [SlopeReads];
longint slope_read_cycle [SlopeReads];

// Stretch of the rules that a read in `at_cycle` falls in, -1 near a boundary. The rule in force
// changes when the charge begins, at the rate change, at a + 9 and at the end of the charge.
function automatic bit near_boundary(input longint at_cycle, input longint boundary);
  return at_cycle > boundary - SlopeEdgeCycles && at_cycle <= boundary + SlopeEdgeCycles;
endfunction

function automatic int slope_stretch(input longint at_cycle, input longint charge_start,
                                     input longint rate_cycle, input longint slope_cycle,
                                     input longint charge_end);
  if (near_boundary(at_cycle, charge_start) || near_boundary(at_cycle, rate_cycle) ||
      near_boundary(at_cycle, slope_cycle) || near_boundary(at_cycle, charge_end))
    return -1;
  if (at_cycle < charge_start) return -1;
  if (at_cycle < rate_cycle) return 0;
  if (at_cycle < slope_cycle) return 1;
  if (at_cycle < charge_end) return 2;
  return 3;
endfunction

// Icarus loses task outputs written straight into array elements, so they go through locals.
task automatic read_slope_credit(inout int reads);
  longint value;
  longint at_cycle;
  read_credit_at(SlopeClass, value, at_cycle);
  slope_read_value[reads] = value;
  slope_read_cycle[reads] = at_cycle;
  reads++;
endtask

task automatic test_cbs_slope_rate_change();
  int unsigned tag;
  longint      start;
  longint      write_cycle;
  longint      rate_cycle;
  longint      slope_cycle;
  longint      charge_end;
  longint      reads_until;
  longint      change_per_cycle [4];
  longint      charge;
  int          reads;
  int          stretch;
  int          pairs [4];
  tb_set_budget(300000);
  mac_ready_always();
  mac_set_rate(1);
  set_idle_slope(SlopeClass, SlopeBefore);
  write_class_mode(SlopeClass, 1);
  wait_cycles(200);

  // FRAME ON THE WIRE
  tag = fabric_frame(SlopeClass, SlopeLength, $urandom);
  wait_on_wire(tag, 2000);
  start = u_mac.fragment_start + 1;  // the encoder counts cycles from 0, the monitors from 1

  // Charged from its start plus 2 at 8 bits a cycle, one cycle per wire byte
  charge_end = start + 2 + longint'(SlopeLength + WireExtraBytes);
  reads_until = charge_end + 200;

  // WRITE, THEN THE RATE
  reads = 0;
  while (u_monitors.cycle < start + SlopeWriteOffset - 40 && reads < SlopeReads) begin
    read_slope_credit(reads);
  end
  gate_write_at(start + SlopeWriteOffset, class_register(SlopeClass, RegIdleSlope),
                {12'h0, slope_q20(SlopeAfter)}, 1'b0);
  write_cycle = u_monitors.last_apb_cycle;
  @(posedge clk_i);
  mac_set_rate(0);
  while (u_cbs.rate_changed_at <= write_cycle) @(posedge clk_i);
  rate_cycle = u_cbs.rate_changed_at;
  slope_cycle = write_cycle + 9;
  tb_info($sformatf("frame start %0d, IDLE_SLOPE write %0d, rate change %0d, charge ends %0d", start,
                    write_cycle, rate_cycle, charge_end));
  if (rate_cycle >= slope_cycle) tb_error("the rate changed too late to precede the new increment");

  // READS
  while (u_monitors.cycle < reads_until && reads < SlopeReads) begin
    read_slope_credit(reads);
  end

  // CHANGE PER CYCLE IN EACH STRETCH
  charge = rule_charge_per_cycle(1);
  change_per_cycle[0] = rule_increment(slope_q20(SlopeBefore), 1) - charge;
  change_per_cycle[1] = rule_increment(slope_q20(SlopeBefore), 0) - charge;
  change_per_cycle[2] = rule_increment(slope_q20(SlopeAfter), 0) - charge;
  change_per_cycle[3] = rule_increment(slope_q20(SlopeAfter), 0);
  foreach (pairs[k]) pairs[k] = 0;
  for (int i = 1; i < reads; i++) begin
    stretch = slope_stretch(slope_read_cycle[i - 1], start + 2, rate_cycle, slope_cycle, charge_end);
    if (stretch < 0 ||
        stretch != slope_stretch(slope_read_cycle[i], start + 2, rate_cycle, slope_cycle, charge_end))
      continue;
    pairs[stretch]++;
    if (slope_read_value[i] - slope_read_value[i - 1] !=
        change_per_cycle[stretch] * (slope_read_cycle[i] - slope_read_cycle[i - 1]))
      expect_credit($sformatf("credit read in cycle %0d after %0d (stretch %0d)", slope_read_cycle[i],
                              slope_read_cycle[i - 1], stretch),
                    slope_read_value[i], slope_read_value[i - 1] +
                        change_per_cycle[stretch] * (slope_read_cycle[i] - slope_read_cycle[i - 1]), 0);
  end
  tb_info($sformatf("%0d reads, the first in cycle %0d, the last in cycle %0d", reads, slope_read_cycle[0],
                    slope_read_cycle[reads - 1]));
  tb_info($sformatf("read pairs checked: %0d at 2.5 Gb/s, %0d with the old slope at 1 Gb/s, %0d with the new slope while charged, %0d after the charge",
                    pairs[0], pairs[1], pairs[2], pairs[3]));
  if (pairs[0] == 0 || pairs[2] == 0 || pairs[3] == 0) tb_error("a stretch of the charge had no pair of reads");

  mac_set_rate(3);
  finish_test();
endtask
