// At 1 Gb/s a 1,500-byte class 0 frame starts under a list that keeps class 0 open, and a change
// to a list whose entry 0 closes class 0 is written right after. The change time must leave the
// frame on the wire room to finish.
task automatic test_gate_change_on_wire();
  localparam longint CycleNs = 10000;
  longint base_ns;
  longint change_ns;
  longint port;
  longint wire_end;
  longint next_cycle;
  int unsigned tag;

  tb_set_budget(300000);
  mac_ready_always();
  mac_set_rate(0);
  gate_start_clock();
  gate_set_mode(0, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(1, CycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, CycleNs);
  gate_change_at(base_ns, "class 0 open");
  gate_wait_until(base_ns * 1000 + 1000000);
  gate_wait_unlocked("class 0 open");

  // the new list waits in the admin bank, its base time many cycles in the past
  gate_list(4, CycleNs, 0, base_ns - 10 * CycleNs);
  gate_entry(0, 8'hFE, 2500);
  gate_entry(1, 8'hFF, 2500);
  gate_entry(2, 8'hFE, 2500);
  gate_entry(3, 8'hFF, 2500);

  // CONFIG_CHANGE as soon as the frame starts
  tag = fabric_frame(0, 1500, $urandom);
  while (!u_monitors.frag_active) gate_tick();
  port = u_monitors.frag_port_time;
  apb_write(RegGateCtrl, 32'h3);
  gate_write_ps = gate_now_ps();
  gate_read_change_time(change_ns);
  wire_end = tul_tb_gate_model_pkg::gm_time_at(port) + longint'(1500 + WireExtraBytes) * 8000;
  $display("MEASURED gate_change_on_wire: change time %0d ns after the frame's wire time ends", (change_ns * 1000 - wire_end) / 1000);
  if (change_ns * 1000 < wire_end)
    tb_error($sformatf("change time %0d ns falls before the frame on the wire ends at %0d ns", change_ns, wire_end / 1000));
  expect_equal("frame on the wire is the class 0 frame", gate_port_of(tag), port);

  // class 0 follows the new list
  next_cycle = change_ns * 1000 + ((gate_now_ns() - change_ns) / CycleNs + 1) * CycleNs * 1000;
  gate_wait_until(next_cycle + 500000);
  tag = fabric_frame(0, 200, $urandom);
  gate_wait_until(next_cycle + 6000000);
  gate_expect_opening(tag, next_cycle + 2500000, "class 0 under the new list");

  mac_set_rate(3);
  gate_release_all();
  finish_test();
endtask
