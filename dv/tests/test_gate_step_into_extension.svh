// A forward step into the extension of the last cycle before a pending change, 2 us before the
// change time, with a class 2 frame waiting in the stretched last entry.
localparam longint ExtStepCycleNs  = 20000;
localparam longint ExtStepExtNs    = 5000;
localparam longint ExtStepIntoNs   = 3000;  // change time after the nominal cycle start
localparam longint ExtStepLandNs   = 1000;  // landing after the nominal end
localparam longint ExtStepDeltaNs  = 3000;

task automatic test_gate_step_into_extension();
  longint first_ns;
  longint base_ns;
  longint nominal_ns;
  longint landed_ns;
  int unsigned tag;

  tb_set_budget(200000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  gate_set_mode(6, GateModeGated);

  // FIRST LIST
  // class 2 in entry 0, class 6 in the last entry
  first_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, ExtStepCycleNs, ExtStepExtNs, first_ns);
  gate_entry(0, 8'hBF, 10000);
  gate_entry(1, 8'hFB, 10000);
  gate_change_at(first_ns, "first list");
  gate_wait_until(first_ns * 1000 + 12000000);
  gate_wait_unlocked("first list");

  // CHANGE INSIDE THE EXTENSION
  base_ns = first_ns + ((gate_now_ns() + 120000 - first_ns) / ExtStepCycleNs + 1) * ExtStepCycleNs +
            ExtStepIntoNs;
  nominal_ns = base_ns - ExtStepIntoNs;
  gate_list(2, 10000, 0, base_ns);
  gate_entry(0, 8'hBF, 5000);
  gate_entry(1, 8'hFB, 5000);
  gate_change_at(base_ns, "second list");

  // STEP INTO THE EXTENSION
  // The frame waits in the last entry, and the step lands with the swap already begun.
  gate_wait_until((nominal_ns - 3000) * 1000);
  tag = fabric_frame(2, 300, $urandom);
  gate_wait_until((nominal_ns + ExtStepLandNs - ExtStepDeltaNs) * 1000);
  ptp_step_at(tb_now() + 2, ExtStepDeltaNs);
  wait_cycles(8);
  landed_ns = tul_tb_gate_model_pkg::gm_time_at(tul_tb_gate_model_pkg::gm_last_step()) / 1000;
  if (landed_ns < nominal_ns + 500 || landed_ns > base_ns - 1500)
    tb_error($sformatf("step landed at %0d ns, meant for %0d ns, change at %0d ns", landed_ns,
                       nominal_ns + ExtStepLandNs, base_ns));

  // CLASS 2 OPENS AT THE CHANGE
  gate_wait_until(base_ns * 1000 + 3000000);
  gate_expect_opening(tag, base_ns * 1000, "class 2 after a step into the extended last entry");
  gate_wait_unlocked("second list");

  gate_release_all();
  finish_test();
endtask
