// A 60 ns window whose first selection instant lies 0.6 ns after its opening. At 10 Gb/s a 63-byte
// frame needs 75 byte times (60.0 ns), so it does not fit the time left of that instant. It ends
// within 3.3 ns of its window as well, so it is dropped at the head and counted.
task automatic test_gate_fit_fraction();
  localparam longint CycleNs = 20000;
  localparam longint ClosedNs = 5000;
  localparam longint WindowNs = 60;
  longint grid;
  longint base_ns;
  longint change_ns;
  longint change;
  longint first_ns;
  longint open;
  longint instant;
  int unsigned tag;

  tb_set_budget(200000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(3, GateModeGated);
  grid = gate_now_ps();
  base_ns = gate_round_us(gate_now_ns() + 100000);

  // OPENING OFF THE SELECTION GRID
  first_ns = ClosedNs;
  forever begin
    open = base_ns * 1000 + first_ns * 1000;
    instant = open + ((grid - open) % ClockPs + ClockPs) % ClockPs;
    if (instant - open == 600) break;
    first_ns++;
    if (first_ns > ClosedNs + 3200) begin
      tb_error("no opening with a selection instant 0.6 ns after it");
      finish_test();
      return;
    end
  end

  gate_list(3, CycleNs, 0, base_ns);
  gate_entry(0, 8'hF7, first_ns);
  gate_entry(1, 8'hFF, WindowNs);
  gate_entry(2, 8'hF7, CycleNs - first_ns - WindowNs);
  gate_change(change_ns);
  expect_equal("change time", change_ns, base_ns);
  change = change_ns * 1000;
  tb_info($sformatf("window of %0d ns, first instant %0d ps after its opening", WindowNs, instant - open));

  // A FRAME OF EXACTLY THE WINDOW
  gate_wait_until(change + 1000000);
  tag = fabric_frame(3, 63, $urandom);
  gate_wait_until(change + 3 * CycleNs * 1000);
  if (gate_port_of(tag) >= 0)
    tb_error($sformatf("63 bytes (60.0 ns) left at cycle %0d with only %0d ps of the window left",
                       gate_port_of(tag), WindowNs * 1000 - (instant - open)));
  expect_equal("63-byte frame fate", model_fate(tag), FateDropUnfit);
  expect_read(class_register(3, RegDropNowindow), 32'd1, "DROP_NOWINDOW of class 3");

  gate_release_all();
  finish_test();
endtask
