// RESERVATION RAISED WHILE THE POOL IS FULL
// Output stalled. Class 0 takes 504 cells and class 6 four more, leaving 4 free. Class 3 then gets
// a reservation of 8, which is more than the pool has. Every step below follows the admission
// rule by hand: a cell needs F >= 1 always, and a class beyond its reservation needs F > U.
int reserve_tags [$];
int reserve_fates [$];

task automatic reserve_frame(input int class_index, input int length, input int fate);
  reserve_tags.push_back(fabric_frame(class_index, length, $urandom));
  reserve_fates.push_back(fate);
  fabric_wait_idle();
  wait_cycles(4);
endtask

task automatic test_config_reservation_full();
  tb_set_budget(1000000);
  for (int c = 0; c < ClassCount; c++) held_expected[c] = 0;
  mac_ready_random(100);
  for (int i = 0; i < 42; i++) reserve_frame(0, 1518, FateLeft);
  reserve_frame(6, 300, FateLeft);
  reserve_frame(6, 60, FateLeft);
  wait_settled();
  held_expected[0] = 504;
  held_expected[6] = 4;
  check_cells(4, "before the reservation");

  // R[3] = 8 with F = 4, so U = 8 for every other class
  set_cell_limits(3, 8, 512);
  reserve_frame(0, 60, FateDropNocell);     // F = 4 is not above U = 8
  reserve_frame(3, 1000, FateDropNocell);   // four cells granted, the fifth finds F = 0
  reserve_frame(3, 300, FateLeft);          // three reserved cells, F = 1
  reserve_frame(6, 60, FateDropNocell);     // F = 1 is not above U = 5
  reserve_frame(3, 60, FateLeft);           // the last free cell, F = 0
  reserve_frame(3, 60, FateDropNocell);     // still under R[3] but no cell exists
  wait_settled();
  held_expected[3] = 4;
  check_cells(0, "pool full after the reservation");
  read_counters();
  expect_equal("DROP_NOCELL[0]", cnt_drop_nocell[0], 1);
  expect_equal("DROP_NOCELL[3]", cnt_drop_nocell[3], 2);
  expect_equal("DROP_NOCELL[6]", cnt_drop_nocell[6], 1);

  // release, then class 3 keeps its 8 reserved cells against a class 0 burst
  mac_ready_always();
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);
  for (int i = 0; i < reserve_tags.size(); i++)
    expect_equal($sformatf("reservation frame %0d fate", i), model_fate(reserve_tags[i]), reserve_fates[i]);
  reserve_tags.delete();
  reserve_fates.delete();
  mac_ready_random(100);
  for (int i = 0; i < 43; i++) reserve_frame(0, 1518, i < 42 ? FateLeft : FateDropNocell);
  reserve_frame(3, 1000, FateLeft);
  wait_settled();
  for (int c = 0; c < ClassCount; c++) held_expected[c] = 0;
  held_expected[0] = 504;
  held_expected[3] = 8;
  check_cells(0, "class 3 on its reservation");
  mac_ready_always();
  wait_drain(DrainTimeoutCycles);
  for (int i = 0; i < reserve_tags.size(); i++)
    expect_equal($sformatf("burst frame %0d fate", i), model_fate(reserve_tags[i]), reserve_fates[i]);
  set_cell_limits(3, 0, 512);
  finish_test();
endtask
