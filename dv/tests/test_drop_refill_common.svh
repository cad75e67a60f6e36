// HEAD DROPS BESIDE A SENDING CLASS
localparam longint RefillClosedNs = 150000;
localparam longint RefillOpenNs = 5000;
localparam longint RefillSendCycleNs = 11380;
localparam longint RefillChangeOffsetNs = 130000;  // list C from the start of list A
localparam int     RefillDrops = 30;
localparam int     RefillSends = 3;

function automatic int refill_send_length(input int index);
  return index == 0 ? 61 : index == 1 ? 1510 : 124;
endfunction

// Times the frame with `tag` left, counted over the whole transmit log
function automatic int refill_times_sent(input int unsigned tag);
  int count = 0;
  for (int unsigned k = 0; k < sent_total() && k < 4096; k++)
    if (sent_tag(sent_total() - 1 - k) == tag) count++;
  return count;
endfunction

// List A keeps the three classes closed while their frames are stored. List C then closes the two
// dropping classes for good and opens the sending class, so both drop every head, one class at a
// time, while the sender starts its frames back to back.
task automatic drop_refill_case(input int sender, input int low, input int high,
                                input logic [7:0] closed_gates, input logic [7:0] send_gates);
  longint base_ns;
  longint change_ns;
  longint change;
  longint previous_port;
  longint port;
  int unsigned low_tags [RefillDrops];
  int unsigned high_tags [RefillDrops];
  int unsigned send_tags [RefillSends];

  tb_set_budget(300000);
  mac_ready_always();
  mac_set_rate(3);
  gate_start_clock();
  gate_set_mode(sender, GateModeGated);
  gate_set_mode(low, GateModeGated);
  gate_set_mode(high, GateModeGated);

  // LIST A
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, RefillClosedNs + RefillOpenNs, 0, base_ns);
  gate_entry(0, closed_gates, RefillClosedNs);
  gate_entry(1, 8'hFF, RefillOpenNs);
  gate_change_at(base_ns, "list A");
  gate_wait_unlocked("list A");
  if (gate_now_ns() >= base_ns + 10000) tb_error("list A installed too late to store the frames");

  // FRAMES WHILE CLOSED
  for (int i = 0; i < RefillDrops; i++) begin
    low_tags[i] = fabric_frame(low, 60 + $urandom_range(540), $urandom);
    high_tags[i] = fabric_frame(high, 60 + $urandom_range(540), $urandom);
  end
  foreach (send_tags[i]) send_tags[i] = fabric_frame(sender, refill_send_length(i), $urandom);

  // LIST C
  gate_list(1, RefillSendCycleNs, 0, base_ns + RefillChangeOffsetNs);
  gate_entry(0, send_gates, RefillSendCycleNs);
  gate_change_at(base_ns + RefillChangeOffsetNs, "list C");
  change_ns = base_ns + RefillChangeOffsetNs;
  change = change_ns * 1000;
  if (fabric_pending() > 0 || gate_now_ps() >= change - 1000000)
    tb_error("frames still arriving 1 us before the change time");
  gate_wait_until(change + 20000000);

  // SENDING CLASS
  previous_port = -1;
  foreach (send_tags[i]) begin
    expect_equal($sformatf("class %0d frame %0d (%0d bytes), times sent", sender, i, refill_send_length(i)),
                 refill_times_sent(send_tags[i]), 1);
    port = gate_port_of(send_tags[i]);
    if (port >= 0 && port < gate_cycle_of(change))
      tb_error($sformatf("class %0d frame %0d left at cycle %0d, before the change time", sender, i, port));
    if (port >= 0 && port <= previous_port)
      tb_error($sformatf("class %0d frame %0d left at cycle %0d, not after the frame before it (%0d)",
                         sender, i, port, previous_port));
    previous_port = port;
  end

  // DROPPING CLASSES
  for (int i = 0; i < RefillDrops; i++) begin
    expect_equal($sformatf("class %0d frame %0d fate", low, i), model_fate(low_tags[i]), FateDropUnfit);
    expect_equal($sformatf("class %0d frame %0d fate", high, i), model_fate(high_tags[i]), FateDropUnfit);
    expect_equal($sformatf("class %0d frame %0d times sent", low, i), refill_times_sent(low_tags[i]), 0);
    expect_equal($sformatf("class %0d frame %0d times sent", high, i), refill_times_sent(high_tags[i]), 0);
  end
  wait_cycles(QuietWaitCycles);
  expect_read(class_register(low, RegDropNowindow), 32'(RefillDrops),
              $sformatf("DROP_NOWINDOW of class %0d", low));
  expect_read(class_register(high, RegDropNowindow), 32'(RefillDrops),
              $sformatf("DROP_NOWINDOW of class %0d", high));
  expect_read(class_register(sender, RegDropNowindow), 32'd0,
              $sformatf("DROP_NOWINDOW of class %0d", sender));
  expect_read(class_register(sender, RegTxFrames), 32'(RefillSends),
              $sformatf("TX_FRAMES of class %0d", sender));

  gate_release_all();
  finish_test();
endtask
