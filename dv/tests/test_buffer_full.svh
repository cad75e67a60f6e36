// Cell counts below are worked out by hand from the admission rule. A 1518-byte frame has 380
// words and takes 12 cells, a 60-byte frame one, a 300-byte frame three and a 1000-byte frame
// eight.
int full_tags [$];
int full_fates [$];
int full_nocell [ClassCount];
int full_sent [ClassCount];

task automatic full_frame(input int class_index, input int length, input int fate);
  full_tags.push_back(fabric_frame(class_index, length, $urandom));
  full_fates.push_back(fate);
  if (fate == FateDropNocell) full_nocell[class_index]++;
  else full_sent[class_index]++;
endtask

task automatic full_results(input string phase);
  read_counters();
  for (int c = 0; c < ClassCount; c++)
    expect_equal($sformatf("%s DROP_NOCELL[%0d]", phase, c), cnt_drop_nocell[c], full_nocell[c]);
endtask

task automatic full_release(input string phase);
  mac_ready_always();
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);
  for (int i = 0; i < full_tags.size(); i++)
    expect_equal($sformatf("%s frame %0d fate", phase, i), model_fate(full_tags[i]), full_fates[i]);
  read_counters();
  for (int c = 0; c < ClassCount; c++)
    expect_equal($sformatf("%s TX_FRAMES[%0d]", phase, c), cnt_tx_frames[c], full_sent[c]);
  full_tags.delete();
  full_fates.delete();
endtask

task automatic test_buffer_full();
  tb_set_budget(1000000);
  for (int c = 0; c < ClassCount; c++) begin
    full_nocell[c] = 0;
    full_sent[c] = 0;
    held_expected[c] = 0;
  end

  // POOL FULL, DEFAULT LIMITS
  // Output stalled: nothing leaves until the release.
  mac_ready_random(100);
  for (int i = 0; i < 42; i++) full_frame(0, 1518, FateLeft);
  for (int i = 0; i < 3; i++) full_frame(0, 1518, FateDropNocell);
  full_frame(6, 60, FateLeft);
  full_frame(6, 300, FateLeft);
  full_frame(6, 1000, FateDropNocell);
  wait_settled();
  held_expected[0] = 504;
  held_expected[6] = 4;
  check_cells(4, "pool full");
  full_results("pool full");
  if (sent_total() != 0) tb_error("frames left while the output was stalled");
  full_release("pool full");

  // RESERVED AND MAX LIMITS
  // Class 1 holds a reservation of 24 cells, class 3 may hold at most 12.
  set_cell_limits(1, 24, 24);
  set_cell_limits(3, 0, 12);
  mac_ready_random(100);
  full_frame(3, 1518, FateLeft);
  full_frame(3, 60, FateDropNocell);

  // class 0 stops where only the class 1 reservation is left
  for (int i = 0; i < 39; i++) full_frame(0, 1518, FateLeft);
  for (int i = 0; i < 6; i++) full_frame(0, 1518, FateDropNocell);

  // class 1 takes its reservation and no more
  full_frame(1, 1518, FateLeft);
  full_frame(1, 1518, FateLeft);
  full_frame(1, 1518, FateDropNocell);
  wait_settled();
  for (int c = 0; c < ClassCount; c++) held_expected[c] = 0;
  held_expected[0] = 468;
  held_expected[1] = 24;
  held_expected[3] = 12;
  check_cells(8, "at limits");

  // A reservation raised while the pool is full keeps the last free cells for class 2.
  set_cell_limits(2, 8, CellCount);
  full_frame(0, 60, FateDropNocell);
  full_frame(2, 60, FateLeft);
  full_frame(5, 60, FateDropNocell);
  full_frame(2, 1518, FateDropNocell);
  wait_settled();
  held_expected[2] = 1;
  check_cells(7, "reservation raised");
  full_results("limits");
  full_release("limits");

  for (int c = 1; c <= 3; c++) set_cell_limits(c, 0, CellCount);
  finish_test();
endtask
