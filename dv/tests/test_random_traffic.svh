// Queues live in the module because Icarus crashes on queues local to an automatic task.
int unsigned random_tags [$];
int random_lengths [$];

// One phase of random traffic. Frames are queued in batches of 100 with their own tvalid gap
// rate. With stall_batches set, every third batch meets a stalled output and fills the buffer.
task automatic random_phase(input int frames, input int max_length, input int max_gap_percent,
                            input int ready_low_percent, input bit stall_batches,
                            input string phase);
  int batch;
  int left [ClassCount];
  int dropped;
  int long_left;
  int fate;
  int length;
  int class_index;

  random_tags.delete();
  random_lengths.delete();
  for (int c = 0; c < ClassCount; c++) left[c] = -stat_frames_out(c);
  batch = 0;
  while (random_tags.size() < frames) begin
    mac_ready_random(stall_batches && batch % 3 == 2 ? 100 : ready_low_percent);
    batch++;
    fabric_set_gaps($urandom_range(0, max_gap_percent));
    for (int k = 0; k < 100 && random_tags.size() < frames; k++) begin
      class_index = $urandom_range(0, ClassCount - 1);
      length = $urandom_range(60, max_length);
      random_tags.push_back(fabric_frame(class_index, length, $urandom));
      random_lengths.push_back(length);
    end
    fabric_wait_idle();
  end
  fabric_set_gaps(0);
  mac_ready_always();
  wait_drain(DrainTimeoutCycles);

  // every frame either left or was refused a cell
  dropped = 0;
  long_left = 0;
  for (int i = 0; i < random_tags.size(); i++) begin
    fate = model_fate(random_tags[i]);
    if (fate == FateLeft) begin
      if (stat_tag_port_time(random_tags[i]) < 0)
        tb_error($sformatf("%s: frame %08h predicted to leave was not seen", phase, random_tags[i]));
      if (random_lengths[i] > 1518) long_left++;
    end else if (fate == FateDropNocell) begin
      dropped++;
    end else begin
      tb_error($sformatf("%s: frame %08h of %0d bytes has fate %0d", phase, random_tags[i], random_lengths[i], fate));
    end
  end
  for (int c = 0; c < ClassCount; c++) left[c] += stat_frames_out(c);
  for (int c = 0; c < ClassCount; c++)
    if (left[c] == 0) tb_error($sformatf("%s: no frame of class %0d left", phase, c));
  if (max_length > 1518 && long_left == 0) tb_error($sformatf("%s: no frame over 1518 bytes left", phase));
  if (stall_batches && dropped == 0) tb_error($sformatf("%s: the stalls never filled the buffer", phase));
  tb_info($sformatf("%s: %0d frames, %0d refused a cell, %0d over 1518 bytes left", phase,
                    random_tags.size(), dropped, long_left));
endtask

task automatic test_random_traffic();
  int frames;
  if (!$value$plusargs("frames=%d", frames)) frames = 1500;
  tb_set_budget(6000000);
  random_phase(frames, 1518, 60, 10, 1'b0, "MaxFrame 1522");
  check_counters();

  apb_write(RegMaxFrame, 32'd2048);
  random_phase(frames, 2044, 30, 30, 1'b1, "MaxFrame 2048");
  check_counters();
  finish_test();
endtask
