// HEAD FRAME WITH NO WINDOW
// Class 3 is gated with a 1 us window in every 10 us. At 10 Gb/s a head frame is kept when
// (D + 12) x 0.8 ns <= 1000 ns - 3.3 ns, so up to 1233 bytes. At 1 Gb/s, 8 ns a byte, up to 112
// bytes. A longer head frame is dropped and counted in DROP_NOWINDOW, and the frames behind it leave.
// The frames that fit keep a few cycles of margin, because the window opens between two clock
// edges and the first word may follow it by up to 2 cycles.

// The model and the monitor learn of a head drop from the test.
task automatic forget_head_drop(input int unsigned tag);
  int frame;
  int position;
  int class_index;
  frame = tag_frame[tag % MaxFrames] - 1;
  if (frame < 0 || fr_tag[frame] != tag) begin
    tb_error($sformatf("head drop of unknown frame %08h", tag));
    return;
  end
  class_index = fr_class[frame];
  position = -1;
  for (int k = 0; k < queue_count[class_index]; k++) if (queue_at(class_index, k) == frame) position = k;
  if (position < 0) begin
    tb_error($sformatf("frame %08h to be dropped is not queued", tag));
    return;
  end
  queue_remove(class_index, position);
  fr_fate[frame] = FateFlushed;
  return_cells(frame);
  u_monitors.forget_stored(class_index, tag);
endtask

int nowindow_tags [$];
int nowindow_fates [$];

task automatic nowindow_frame(input int length, input bit fits);
  int unsigned tag;
  tag = fabric_frame(3, length, $urandom);
  fabric_wait_idle();
  wait_cycles(StoreLatencyMax + 4);
  if (!fits) forget_head_drop(tag);
  nowindow_tags.push_back(tag);
  nowindow_fates.push_back(fits ? FateLeft : FateFlushed);
endtask

task automatic test_config_drop_nowindow();
  logic [31:0] count;
  tb_set_budget(2000000);
  write_class_mode(3, 3);
  load_two_entries(8'hFF, 1000, 8'hF7, 9000);

  nowindow_frame(1000, 1'b1);
  nowindow_frame(1225, 1'b1);
  nowindow_frame(1239, 1'b0);
  nowindow_frame(600, 1'b1);
  nowindow_frame(1500, 1'b0);
  nowindow_frame(1000, 1'b1);
  wait_cycles(20000);
  apb_read(class_register(3, RegDropNowindow), count);
  expect_equal("DROP_NOWINDOW[3] at 10 Gb/s", count, 2);

  mac_set_rate(0);
  wait_cycles(100);
  nowindow_frame(110, 1'b1);
  nowindow_frame(114, 1'b0);
  nowindow_frame(60, 1'b1);
  wait_cycles(20000);
  apb_read(class_register(3, RegDropNowindow), count);
  expect_equal("DROP_NOWINDOW[3] at 1 Gb/s", count, 3);
  for (int c = 0; c < ClassCount; c++) begin
    apb_read(class_register(c, RegDropRemainder), count);
    expect_equal($sformatf("DROP_REMAINDER[%0d] without preemption", c), count, 0);
    if (c != 3) begin
      apb_read(class_register(c, RegDropNowindow), count);
      expect_equal($sformatf("DROP_NOWINDOW[%0d]", c), count, 0);
    end
  end
  for (int i = 0; i < nowindow_tags.size(); i++)
    expect_equal($sformatf("gated frame %0d fate", i), model_fate(nowindow_tags[i]), nowindow_fates[i]);
  apb_write(RegGateCtrl, 32'h0);
  write_class_mode(3, 0);
  mac_set_rate(3);
  finish_test();
endtask
