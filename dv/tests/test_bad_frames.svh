// Expected results of the bad frame cases, counted here from the specification rules
int bad_tags [$];
int bad_fates [$];
int bad_expected [ClassCount][CntKinds];
int bad_orphans;

task automatic bad_frame(input int class_index, input int length, input fab_opt_t option,
                         input int fate);
  bad_tags.push_back(fabric_frame_opt(class_index, length, $urandom, option));
  bad_fates.push_back(fate);
  case (fate)
    FateLeft:        bad_expected[class_index][CntTxFrames]++;
    FateDropShort:   bad_expected[class_index][CntDropShort]++;
    FateDropLong:    bad_expected[class_index][CntDropLong]++;
    FateDropKeep:    bad_expected[class_index][CntDropKeep]++;
    FateDropAborted: bad_expected[class_index][CntDropAborted]++;
    default: tb_error($sformatf("bad_frames: no expectation for fate %0d", fate));
  endcase
endtask

function automatic fab_opt_t keep_option(input int word, input logic [3:0] keep);
  fab_opt_t option = fabric_opt_none();
  option.bad_keep_word = word;
  option.bad_keep = keep;
  return option;
endfunction

task automatic set_max_frame(input int bytes);
  fabric_wait_idle();
  wait_cycles(4);
  apb_write(RegMaxFrame, 32'(bytes));
endtask

// A MAX_FRAME write lands while a frame is being received.
task automatic max_frame_during_frame(input int class_index, input int length, input int new_max,
                                      input int fate);
  fabric_wait_idle();
  bad_frame(class_index, length, fabric_opt_none(), fate);
  while (!(u_monitors.rx_active && u_monitors.rx_words > 20)) wait_cycles(1);
  apb_write(RegMaxFrame, 32'(new_max));
endtask

task automatic test_bad_frames();
  fab_opt_t option;
  fab_opt_t none;
  tb_set_budget(400000);
  none = fabric_opt_none();
  for (int c = 0; c < ClassCount; c++)
    for (int k = 0; k < CntKinds; k++) bad_expected[c][k] = 0;
  bad_orphans = 0;

  // SHORT
  bad_frame(1, 59, none, FateDropShort);
  bad_frame(1, 1, none, FateDropShort);
  bad_frame(1, 56, none, FateDropShort);
  bad_frame(1, 9, none, FateDropShort);
  bad_frame(1, 60, none, FateLeft);

  // LONG
  bad_frame(2, 1518, none, FateLeft);
  bad_frame(2, 1519, none, FateDropLong);
  bad_frame(2, 1600, none, FateDropLong);
  set_max_frame(2048);
  bad_frame(2, 2044, none, FateLeft);
  bad_frame(2, 2045, none, FateDropLong);
  set_max_frame(64);
  bad_frame(2, 60, none, FateLeft);
  bad_frame(2, 61, none, FateDropLong);
  set_max_frame(1522);

  // frames keep the MAX_FRAME in force at their start word
  max_frame_during_frame(2, 2000, 2048, FateDropLong);
  max_frame_during_frame(2, 2000, 1522, FateLeft);

  // KEEP
  bad_frame(3, 200, keep_option(5, 4'b0111), FateDropKeep);
  bad_frame(3, 200, keep_option(49, 4'b1110), FateDropKeep);
  bad_frame(3, 200, keep_option(49, 4'b0000), FateDropKeep);
  bad_frame(3, 200, keep_option(0, 4'b0000), FateDropKeep);
  bad_frame(3, 203, none, FateLeft);

  // first reason wins: keep before short and long, long before a later keep
  bad_frame(3, 20, keep_option(4, 4'b0110), FateDropKeep);
  bad_frame(3, 1600, keep_option(379, 4'b0011), FateDropKeep);
  bad_frame(3, 1600, keep_option(390, 4'b0011), FateDropLong);

  // ABORTED
  option = fabric_opt_none();
  option.abort_after_words = 10;
  bad_frame(4, 400, option, FateDropAborted);
  bad_frame(4, 100, none, FateLeft);
  option.abort_after_words = 1;
  bad_frame(4, 100, option, FateDropAborted);
  bad_frame(4, 100, none, FateLeft);

  // the second part of a frame cut by a start word is a frame of its own
  option = fabric_opt_none();
  option.extra_start_word = 7;
  bad_frame(4, 300, option, FateDropAborted);
  bad_expected[4][CntTxFrames]++;

  // a frame already dropped as long is not counted again when a start word cuts it
  set_max_frame(64);
  option = fabric_opt_none();
  option.abort_after_words = 30;
  bad_frame(4, 400, option, FateDropLong);
  bad_frame(4, 60, none, FateLeft);
  set_max_frame(1522);

  // ORPHANS
  for (int i = 0; i < 5; i++) fabric_word(32'hDEAD_0000 + 32'(i), 4'b1111, i == 4, 4'b0000);
  bad_orphans += 5;
  option = fabric_opt_none();
  option.no_start = 1'b1;
  void'(fabric_frame_opt(5, 100, $urandom, option));
  bad_orphans += 25;

  // class bits on words after the start word are ignored
  option = fabric_opt_none();
  option.noisy_class = 1'b1;
  bad_frame(6, 300, option, FateLeft);

  // stream back in step: a good frame of every class
  for (int c = 0; c < ClassCount; c++) bad_frame(c, 64 + c, none, FateLeft);
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);

  // RESULTS
  for (int i = 0; i < bad_tags.size(); i++)
    expect_equal($sformatf("bad_frames case %0d fate", i), model_fate(bad_tags[i]), bad_fates[i]);
  read_counters();
  for (int c = 0; c < ClassCount; c++) begin
    expect_equal($sformatf("TX_FRAMES[%0d]", c), cnt_tx_frames[c], bad_expected[c][CntTxFrames]);
    expect_equal($sformatf("DROP_SHORT[%0d]", c), cnt_drop_short[c], bad_expected[c][CntDropShort]);
    expect_equal($sformatf("DROP_LONG[%0d]", c), cnt_drop_long[c], bad_expected[c][CntDropLong]);
    expect_equal($sformatf("DROP_KEEP[%0d]", c), cnt_drop_keep[c], bad_expected[c][CntDropKeep]);
    expect_equal($sformatf("DROP_NOCELL[%0d]", c), cnt_drop_nocell[c], 0);
    expect_equal($sformatf("DROP_ABORTED[%0d]", c), cnt_drop_aborted[c],
                 bad_expected[c][CntDropAborted]);
  end
  expect_equal("ORPHAN_WORDS", cnt_orphan_words, bad_orphans);
  check_counters();
  finish_test();
endtask
