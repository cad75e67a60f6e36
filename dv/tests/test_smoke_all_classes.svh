task automatic wait_frame_started(input int unsigned tag, input int timeout_cycles);
  for (int i = 0; i < timeout_cycles; i++) begin
    if (u_monitors.frag_active && u_monitors.frame_word0[0] == tag) return;
    wait_cycles(1);
  end
  tb_error($sformatf("frame %08h did not start within %0d cycles", tag, timeout_cycles));
endtask

task automatic test_smoke_all_classes();
  int unsigned tag;
  int unsigned blocker;
  int unsigned tags [ClassCount];
  int frames_before;
  int unsigned first_sent;
  longint port_time [ClassCount];
  tb_set_budget(400000);

  for (int rate = 3; rate >= 0; rate--) begin
    mac_set_rate(rate);
    wait_cycles(2 * TxLeadCycles);

    // one frame of every class to an idle port
    for (int c = 0; c < ClassCount; c++) begin
      frames_before = stat_frames_out(c);
      tag = fabric_frame(c, 60 + 13 * c + rate, tb_seed + 16 * rate + c);
      wait_drain(20000);
      expect_equal($sformatf("rate %0d class %0d frames out", rate, c), stat_frames_out(c),
                   frames_before + 1);
      expect_equal($sformatf("rate %0d class %0d fate", rate, c), model_fate(tag), FateLeft);
    end

    // Frames of all classes wait behind a long frame, so they are eligible in the same sample
    // and leave from class 7 down.
    blocker = fabric_frame(0, 1518, tb_seed + 100 + rate);
    wait_frame_started(blocker, 20000);
    for (int c = 0; c < ClassCount; c++) tags[c] = fabric_frame(c, 60, tb_seed + 200 + c);
    first_sent = sent_total() + 1;
    wait_drain(60000);
    for (int c = 0; c < ClassCount; c++) begin
      port_time[c] = stat_tag_port_time(tags[c]);
      if (port_time[c] < 0) tb_error($sformatf("rate %0d class %0d frame never left", rate, c));
    end
    for (int c = ClassCount - 1; c > 0; c--) begin
      if (port_time[c] >= port_time[c-1])
        tb_error($sformatf("rate %0d: class %0d left at %0d, not before class %0d at %0d", rate, c,
                           port_time[c], c - 1, port_time[c-1]));
    end
    for (int k = 0; k < ClassCount; k++)
      expect_equal($sformatf("rate %0d priority order, frame %0d class", rate, k),
                   sent_class(first_sent + k), ClassCount - 1 - k);
  end
  finish_test();
endtask
