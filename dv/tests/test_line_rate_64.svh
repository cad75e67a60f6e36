task automatic test_line_rate_64();
  localparam int Frames = 1200;
  localparam int TargetGap = 21;
  int unsigned first;
  int unsigned tags [Frames];
  longint gap;
  longint min_gap;
  longint max_gap;
  int wrong;
  tb_set_budget(200000);
  mac_set_rate(3);
  mac_ready_always();
  fabric_set_gaps(0);
  fabric_set_idle(0, 0);
  wait_cycles(2 * TxLeadCycles);

  // 60 fabric bytes arrive in 15 cycles and take 21 on the wire, so a queue builds at once
  first = sent_total();
  for (int i = 0; i < Frames; i++) tags[i] = fabric_frame(5, 60, tb_seed + i);
  wait_drain(DrainTimeoutCycles);
  expect_equal("64-byte frames sent", sent_total() - first, Frames);
  for (int i = 0; i < Frames; i++)
    if (sent_tag(first + i) != tags[i])
      tb_error($sformatf("frame %0d out is %08h, expected %08h", i, sent_tag(first + i), tags[i]));

  min_gap = -1;
  max_gap = -1;
  wrong = 0;
  for (int i = 1; i < Frames; i++) begin
    gap = sent_port_time(first + i) - sent_port_time(first + i - 1);
    if (min_gap < 0 || gap < min_gap) min_gap = gap;
    if (gap > max_gap) max_gap = gap;
    if (gap != TargetGap) begin
      wrong++;
      if (wrong <= 10) tb_error($sformatf("gap before frame %0d is %0d cycles, not %0d", i, gap, TargetGap));
    end
  end
  $display("MEASURED line_rate_64: %0d frames, min/max gap %0d/%0d cycles (target %0d)",
           sent_total() - first, min_gap, max_gap, TargetGap);
  if (wrong > 0) tb_error($sformatf("%0d of %0d gaps differ from %0d cycles", wrong, Frames - 1, TargetGap));
  finish_test();
endtask
