// SHAPER HELPERS
localparam real BandwidthLimitPercent = 0.1;
localparam int  FeedBytes = 6000;              // stored behind the frame on the wire

int feed_classes [$];
int feed_min_length;
int feed_max_length;

function automatic logic [19:0] slope_q20(input real fraction);
  return 20'($rtoi(fraction * 1048576.0 + 0.5));
endfunction

task automatic write_class_mode(input int class_index, input int mode);
  apb_write(class_register(class_index, RegClassMode), 32'(mode));
endtask

task automatic set_idle_slope(input int class_index, input real fraction);
  apb_write(class_register(class_index, RegIdleSlope), {12'h0, slope_q20(fraction)});
endtask

// CREDIT_HI, CREDIT_LO, CREDIT_HI until both high halves agree. The credit monitor compares every
// such read with its own model.
task automatic read_credit(input int class_index, output real bits);
  logic [31:0] high_first;
  logic [31:0] low;
  logic [31:0] high_second;
  longint value;
  for (int attempt = 0; attempt < 4; attempt++) begin
    apb_read(class_register(class_index, RegCreditHi), high_first);
    apb_read(class_register(class_index, RegCreditLo), low);
    apb_read(class_register(class_index, RegCreditHi), high_second);
    if (high_first == high_second) break;
  end
  value = longint'({{24{high_second[7]}}, high_second[7:0], low});
  bits = real'(value) / 1048576.0;
endtask

task automatic expect_credit_zero(input int class_index, input string what);
  real bits;
  read_credit(class_index, bits);
  if (bits != 0.0) tb_error($sformatf("%s: class %0d credit reads %0.2f bits, expected 0", what, class_index, bits));
endtask

// Keeps every fed class at least FeedBytes deep behind the frame on the wire, the first class of
// the list first. The next frame is queued while the last words of the one before are still on
// the fabric, so that the fabric never idles between them.
function automatic int stored_bytes(input int class_index);
  int total;
  total = 0;
  for (int k = 1; k < queue_count[class_index]; k++) total += fr_len[queue_at(class_index, k)];
  return total;
endfunction

function automatic void feed_step();
  int chosen;
  if (fabric_pending() > 2) return;
  chosen = -1;
  foreach (feed_classes[i])
    if (chosen < 0 && stored_bytes(feed_classes[i]) < FeedBytes) chosen = feed_classes[i];
  if (chosen >= 0) void'(fabric_frame(chosen, $urandom_range(feed_min_length, feed_max_length), $urandom));
endfunction

task automatic feed_cycles(input int cycles);
  repeat (cycles) begin
    @(posedge clk_i);
    feed_step();
  end
endtask

task automatic feed_stop();
  feed_classes.delete();
endtask

// Feeds until `frames` more frames of the given class have started.
task automatic feed_until_sent(input int class_index, input int frames);
  int target;
  target = stat_frames_out(class_index) + frames;
  while (stat_frames_out(class_index) < target) begin
    @(posedge clk_i);
    feed_step();
  end
endtask

// Share of the port rate a class used in its window, and its error against the idle slope in
// percent. Fails above the limit, and when the window was broken.
task automatic bandwidth_result(input int class_index, input real fraction, input real limit_percent,
                                input int min_frames, input string what);
  real measured;
  real error_percent;
  measured = u_cbs.measured_fraction(class_index);
  error_percent = (measured - fraction) / fraction * 100.0;
  $display("MEASURED %s class %0d: idleSlope %0.6f of the port rate, measured %0.6f over %0d frames, error %0.4f%% (requirement %0.1f%%)",
           what, class_index, fraction, measured, u_cbs.measure_frames[class_index], error_percent,
           limit_percent);
  if (u_cbs.measure_frames[class_index] < min_frames)
    tb_error($sformatf("%s class %0d: %0d frames in the window, at least %0d needed", what, class_index,
                       u_cbs.measure_frames[class_index], min_frames));
  if (u_cbs.measure_starved[class_index] != 0)
    tb_error($sformatf("%s class %0d ran out of frames in the window for %0d cycles", what, class_index,
                       u_cbs.measure_starved[class_index]));
  if (u_cbs.measure_rate_moved[class_index])
    tb_error($sformatf("%s class %0d: the link rate changed inside the window", what, class_index));
  if (error_percent > limit_percent || error_percent < -limit_percent)
    tb_error($sformatf("%s class %0d: bandwidth error %0.4f%% above %0.1f%%", what, class_index,
                       error_percent, limit_percent));
endtask

task automatic expect_monitor_active(input int unsigned bound_before, input int unsigned start_before,
                                     input string what);
  if (u_cbs.bound_checks == bound_before) tb_error({what, ": the credit bound monitor checked nothing"});
  if (u_cbs.start_checks == start_before) tb_error({what, ": no CBS frame start was checked"});
  $display("INFO %s: credit monitor made %0d bound checks, %0d start checks and %0d credit read checks",
           what, u_cbs.bound_checks - bound_before, u_cbs.start_checks - start_before,
           u_cbs.credit_reads_checked);
endtask

// BANDWIDTH
// Three CBS classes over two strict classes that take what is left, all backlogged with frames of
// 60 to 1518 bytes. Each CBS class is measured from its first to its last start in the window.
localparam int BandwidthClasses = 3;
localparam int ExpressPeriod = 2500;          // cycles between express frames that cut CBS frames
localparam int CreditReadPeriod = 100000;
int  bandwidth_class [BandwidthClasses] = '{6, 5, 4};
real bandwidth_slope [BandwidthClasses] = '{0.25, 0.15, 0.10};

task automatic run_bandwidth(input int frames, input bit preempt, input string what);
  int unsigned sent_before;
  int unsigned bound_before;
  int unsigned start_before;
  int unsigned reads_before;
  int cbs_sent;
  int waited;
  bit backlogged;
  real credit;
  bound_before = u_cbs.bound_checks;
  reads_before = u_cbs.credit_reads_checked;
  start_before = u_cbs.start_checks;

  // CONFIGURATION
  for (int i = 0; i < BandwidthClasses; i++) begin
    set_idle_slope(bandwidth_class[i], bandwidth_slope[i]);
    write_class_mode(bandwidth_class[i], preempt ? 32'h11 : 32'h1);
  end
  if (preempt) begin
    write_class_mode(1, 32'h10);
    write_class_mode(0, 32'h10);
    mac_set_verified(1'b1);
    apb_write(RegCtrl, 32'h1);
  end

  // WARM UP
  // Each CBS class stored FeedBytes deep before the window opens
  feed_min_length = 60;
  feed_max_length = 1518;
  feed_classes = '{6, 5, 4, 1, 0};
  waited = 0;
  do begin
    feed_cycles(100);
    waited += 100;
    backlogged = 1'b1;
    for (int i = 0; i < BandwidthClasses; i++)
      if (stored_bytes(bandwidth_class[i]) < FeedBytes) backlogged = 1'b0;
  end while (!backlogged && waited < 100000);
  if (!backlogged) tb_error({what, ": the CBS classes never filled up"});

  // WINDOW
  for (int i = 0; i < BandwidthClasses; i++) u_cbs.measure_begin(bandwidth_class[i]);
  cbs_sent = 0;
  sent_before = 0;
  for (int i = 0; i < BandwidthClasses; i++) sent_before += stat_frames_out(bandwidth_class[i]);
  while (cbs_sent < frames) begin
    @(posedge clk_i);
    feed_step();
    if (preempt && u_cbs.cycle % ExpressPeriod == 0) void'(fabric_frame(7, 124, $urandom));

    // credit reads under load, compared with the model by the credit monitor
    if (u_cbs.cycle % CreditReadPeriod == 0)
      for (int i = 0; i < BandwidthClasses; i++) read_credit(bandwidth_class[i], credit);
    cbs_sent = -int'(sent_before);
    for (int i = 0; i < BandwidthClasses; i++) cbs_sent += stat_frames_out(bandwidth_class[i]);
  end
  for (int i = 0; i < BandwidthClasses; i++) u_cbs.measure_end(bandwidth_class[i]);
  feed_stop();

  for (int i = 0; i < BandwidthClasses; i++)
    bandwidth_result(bandwidth_class[i], bandwidth_slope[i], BandwidthLimitPercent, frames / 10, what);
  expect_monitor_active(bound_before, start_before, what);
  if (u_cbs.credit_reads_checked == reads_before) tb_error({what, ": no credit read was compared"});
endtask

task automatic test_cbs_bandwidth();
  int frames;
  if (!$value$plusargs("frames=%d", frames)) frames = 10000;
  tb_set_budget(longint'(frames) * 800 + 200000);
  run_bandwidth(frames, 1'b0, "cbs_bandwidth");
  finish_test();
endtask

// Class 7 is express and strict with its own frames, so the CBS frames below it are cut.
task automatic test_cbs_bandwidth_preempt();
  int frames;
  if (!$value$plusargs("frames=%d", frames)) frames = 10000;
  tb_set_budget(longint'(frames) * 800 + 200000);
  run_bandwidth(frames, 1'b1, "cbs_bandwidth_preempt");
  if (u_mac.fragment_count <= sent_total())
    tb_error("no CBS frame was cut by an express frame");
  apb_write(RegCtrl, 32'h0);
  mac_set_verified(1'b0);
  finish_test();
endtask
