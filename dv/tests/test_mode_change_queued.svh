// MODE HELPERS
// Consecutive starts of one class in the monitor log, from frame `first` on, must follow each
// other by exactly the wire time, as a strict class alone on the port does.
task automatic expect_back_to_back(input int class_index, input int unsigned first, input int count,
                                   input string what);
  int unsigned previous;
  int checked;
  previous = first;
  checked = 0;
  for (int unsigned i = first + 1; i < sent_total() && checked < count; i++) begin
    if (sent_class(i) != class_index) continue;
    expect_equal($sformatf("%s: start after frame of %0d bytes", what, sent_length(previous)),
                 sent_port_time(i) - sent_port_time(previous),
                 frame_wire_cycles(sent_length(previous), 3));
    previous = i;
    checked++;
  end
  expect_equal({what, ": back-to-back starts checked"}, checked, count);
endtask

// As above, for the pairs whose second frame was stored and eligible a selection lead before the
// wire came free. Frames of the warm-up can still be in reception when their turn comes.
task automatic expect_back_to_back_stored(input int class_index, input int unsigned first, input int count,
                                          input string what);
  int unsigned previous;
  int checked;
  longint wire_free;
  previous = first;
  checked = 0;
  for (int unsigned i = first + 1; i < sent_total(); i++) begin
    if (sent_class(i) != class_index) continue;
    wire_free = sent_port_time(previous) + frame_wire_cycles(sent_length(previous), 3);
    if (sent_tlast(i) + StoreLatencyMax + TxLeadCycles <= wire_free) begin
      expect_equal($sformatf("%s: start after frame of %0d bytes", what, sent_length(previous)),
                   sent_port_time(i) - sent_port_time(previous),
                   frame_wire_cycles(sent_length(previous), 3));
      checked++;
    end
    previous = i;
  end
  if (checked < count)
    tb_error($sformatf("%s: %0d back-to-back starts checked, at least %0d needed", what, checked, count));
endtask

function automatic int unsigned last_sent_of(input int class_index);
  for (int unsigned i = sent_total(); i > 0; i--) if (sent_class(i - 1) == class_index) return i - 1;
  return 0;
endfunction

// MODE CHANGE WITH FRAMES QUEUED
// Class 4 runs strict and backlogged, then turns CBS at 0.25 with frames waiting, then strict
// again. A backlogged class takes the new mode at its next fragment start, and that frame is
// charged under the new mode.
task automatic test_mode_change_queued();
  int unsigned bound_before;
  int unsigned start_before;
  int unsigned first;
  real entry_bits;
  tb_set_budget(2000000);
  bound_before = u_cbs.bound_checks;
  start_before = u_cbs.start_checks;
  feed_min_length = 60;
  feed_max_length = 1518;
  feed_classes = '{4};
  set_idle_slope(4, 0.25);
  feed_until_sent(4, 8);
  expect_back_to_back_stored(4, last_sent_of(4) - 7, 2, "strict before the change");

  // strict to CBS
  // The fabric outruns the port by the 24 overhead bytes of each frame, so a backlog builds
  for (int wait_round = 0; wait_round < 100 && queue_count[4] < 2; wait_round++) feed_cycles(100);
  if (queue_count[4] < 2) tb_error("mode_change_queued: fewer than two frames queued at the change to CBS");
  write_class_mode(4, 1);
  while (u_cbs.mode[4] != 1) feed_cycles(1);
  feed_cycles(16);
  read_credit(4, entry_bits);
  $display("MEASURED mode_change_queued class 4 credit %0.1f bits 16 cycles into the first frame under CBS (requirement below 0)",
           entry_bits);
  if (entry_bits >= 0.0)
    tb_error($sformatf("mode_change_queued: the first class 4 frame after the change to CBS left the credit at %0.1f bits, not charged",
                       entry_bits));
  rate_phase(4, 0.25, 3, window_frames(), "mode_change_queued CBS");

  // CBS to strict
  if (queue_count[4] < 2) tb_error("mode_change_queued: fewer than two frames queued at the change to strict");
  write_class_mode(4, 0);
  feed_until_sent(4, 2);
  first = last_sent_of(4);
  feed_until_sent(4, 8);
  expect_back_to_back(4, first, 6, "strict after CBS");
  expect_credit_zero(4, "strict after CBS");
  feed_stop();
  expect_monitor_active(bound_before, start_before, "mode_change_queued");
  finish_test();
endtask
