// CQF HELPERS
// Class 3 is the odd member and class 2 the even one. Entry 0 opens the odd gate and entry 1 the
// even gate, every other class stays open.
localparam int CqfOdd = 3;
localparam int CqfEven = 2;
localparam int CqfListWait = 25000;            // cycles for the compile of a short list

longint cqf_change_ns;
longint cqf_phase_ns;

task automatic wait_for_ns(input longint t_ns);
  while (longint'(ptp_ns_now()) < t_ns) @(posedge clk_i);
endtask

// Loads a two-entry list, enables it and reads the change time back for the monitors.
task automatic load_two_entries(input logic [7:0] first_gates, input longint first_ns,
                                input logic [7:0] second_gates, input longint second_ns);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] status;
  longint base_ns;
  int polls;
  apb_write(AdminWindowBase, {24'h0, first_gates});
  apb_write(AdminWindowBase + 16'h4, 32'(first_ns));
  apb_write(AdminWindowBase + 16'h8, {24'h0, second_gates});
  apb_write(AdminWindowBase + 16'hC, 32'(second_ns));
  apb_write(RegAdminListLen, 32'd2);
  apb_write(RegAdminCycleTime, 32'(first_ns + second_ns));
  apb_write(RegAdminCycleExt, 32'd0);

  // a base time well after the compile, in whole microseconds
  base_ns = (longint'(ptp_ns_now()) / 1000 + 200) * 1000;
  apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
  apb_write(RegAdminBaseSecHi, 32'd0);
  apb_write(RegGateCtrl, 32'h3);
  wait_cycles(CqfListWait);
  apb_read(16'h007C, low);
  apb_read(16'h0080, high);
  cqf_change_ns = longint'({high, low});
  if (cqf_change_ns != base_ns) tb_error($sformatf("CHANGE_TIME %0d ns, the base time %0d ns lies ahead", cqf_change_ns, base_ns));
  wait_for_ns(cqf_change_ns + 1000);
  polls = 0;
  do begin
    apb_read(RegStatus, status);
    polls++;
  end while (status[1:0] != 2'b00 && polls < 10000);
  if (status[1:0] != 2'b00) tb_error("the list change never completed");
endtask

task automatic cqf_load_list(input longint phase_ns);
  cqf_phase_ns = phase_ns;
  load_two_entries(8'hFF & ~(8'h1 << CqfEven), phase_ns, 8'hFF & ~(8'h1 << CqfOdd), phase_ns);
endtask

task automatic cqf_enable_pair();
  write_class_mode(CqfOdd, 2);
  write_class_mode(CqfEven, 2);
  apb_write(RegCqfPair, 32'h1 | (32'(CqfOdd) << 4) | (32'(CqfEven) << 8));
endtask

// Start of CQF cycle j after the change, and the member whose gate is closed in it
function automatic longint cqf_boundary(input int j);
  return cqf_change_ns + longint'(j) * cqf_phase_ns;
endfunction

function automatic int cqf_closed_member(input int j);
  return (j % 2 == 0) ? CqfEven : CqfOdd;
endfunction

task automatic cqf_disable();
  apb_write(RegCqfPair, 32'h0);
  apb_write(RegGateCtrl, 32'h0);
  write_class_mode(CqfOdd, 0);
  write_class_mode(CqfEven, 0);
endtask

// CQF BOUNDARY DURING ARRIVAL
// Around several cycle boundaries: a 1500-byte frame whose first byte comes 600 ns before the
// boundary and whose tail arrives after it, a frame wholly before it and one just after it. Each
// goes to the member closed at its first byte and leaves in the next CQF cycle.
int cqf_tags [$];
int cqf_expected_queue [$];
int cqf_sent [ClassCount];

task automatic cqf_frame_at(input longint t_ns, input int user_class, input int length, input int j);
  wait_for_ns(t_ns);
  cqf_tags.push_back(fabric_frame(user_class, length, $urandom));
  cqf_expected_queue.push_back(cqf_closed_member(j));
  cqf_sent[cqf_closed_member(j)]++;
endtask

task automatic test_cqf_boundary_arrival();
  int unsigned checked_before;
  int frames;
  tb_set_budget(2000000);
  for (int c = 0; c < ClassCount; c++) cqf_sent[c] = 0;
  checked_before = u_cbs.cqf_checked;
  cqf_enable_pair();
  cqf_load_list(20000);

  frames = 0;
  for (int j = 1; j <= 6; j++) begin
    cqf_frame_at(cqf_boundary(j) - 3000, (j % 2 == 0) ? CqfOdd : CqfEven, 1000, j - 1);
    cqf_frame_at(cqf_boundary(j) - 600, (j % 2 == 0) ? CqfEven : CqfOdd, 1500, j - 1);
    cqf_frame_at(cqf_boundary(j) + 300, CqfOdd, 200, j);
    cqf_frame_at(cqf_boundary(j) + 800, CqfEven, 61, j);
    frames += 4;
  end
  wait_for_ns(cqf_boundary(9));
  wait_cycles(QuietWaitCycles);

  for (int i = 0; i < cqf_tags.size(); i++)
    expect_equal($sformatf("CQF frame %0d fate", i), model_fate(cqf_tags[i]), FateLeft);
  read_counters();
  expect_equal("TX_FRAMES of the odd member", cnt_tx_frames[CqfOdd], cqf_sent[CqfOdd]);
  expect_equal("TX_FRAMES of the even member", cnt_tx_frames[CqfEven], cqf_sent[CqfEven]);
  expect_equal("CQF_OVERRUN of the odd member", cnt_cqf_overrun[CqfOdd], 0);
  expect_equal("CQF_OVERRUN of the even member", cnt_cqf_overrun[CqfEven], 0);
  expect_equal("CQF frames checked for cycle k to k+1", u_cbs.cqf_checked - checked_before, frames);
  expect_equal("CQF frames late", u_cbs.cqf_late, 0);
  cqf_disable();
  finish_test();
endtask
