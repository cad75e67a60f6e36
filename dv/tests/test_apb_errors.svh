int refused_cases;

localparam int UnmappedCount = 11;
localparam int ReadOnlyCount = 28;
logic [15:0] unmapped_addresses [UnmappedCount] = '{
  16'h0034, 16'h0038, 16'h003C, 16'h0088, 16'h00FC, 16'h013C, 16'h02FC, 16'h0300, 16'h3FFC,
  16'h8000, 16'hFFFC
};
logic [15:0] read_only_addresses [ReadOnlyCount] = '{
  16'h0000, 16'h0008, 16'h0014, 16'h0024, 16'h0028, 16'h002C, 16'h0030, 16'h0060, 16'h0064,
  16'h0068, 16'h006C, 16'h0070, 16'h0074, 16'h0078, 16'h007C, 16'h0080, 16'h0084, 16'h018C,
  16'h0110, 16'h0114, 16'h0258, 16'h01DC, 16'h02AC, 16'h02F0, 16'h6000, 16'h7FFC, 16'h0134,
  16'h02F8
};

// A refused access changes nothing, sets CONFIG_ERROR, records the address and raises irq_o
// when CONFIG_ERROR is enabled.
task automatic expect_refused(input bit write, input logic [15:0] address, input logic [31:0] data,
                              input logic [3:0] strobes, input bit readable);
  logic [31:0] value_before;
  logic [31:0] value_after;
  logic [31:0] read_data;
  bit error;
  bit irq_enabled;
  int waits;
  string what;
  what = $sformatf("%s %04h data %08h strobes %b", write ? "write" : "read", address, data, strobes);
  irq_enabled = refused_cases % 2 == 0;
  refused_cases++;
  apb_write(RegIrqEnable, irq_enabled ? 32'h2 : 32'h0);
  if (readable) apb_read(address, value_before);

  apb_access(write, address, data, strobes, read_data, error, waits);
  if (!error) tb_error({what, ": no PSLVERR"});
  if (readable && address != RegErrorAddr) begin
    apb_read(address, value_after);
    if (value_after !== value_before) tb_error($sformatf("%s: register changed from %08h to %08h", what, value_before, value_after));
  end
  apb_read(RegIrqStatus, read_data);
  if (read_data[1] !== 1'b1) tb_error({what, ": IRQ_STATUS.CONFIG_ERROR not set"});
  apb_read(RegErrorAddr, read_data);
  if (read_data !== {16'h0, address}) tb_error($sformatf("%s: ERROR_ADDR %08h", what, read_data));
  wait_cycles(2);
  if (u_monitors.irq_o !== irq_enabled) tb_error($sformatf("%s: irq_o %b with IRQ_ENABLE %b", what,
                                                           u_monitors.irq_o, irq_enabled));

  // write-1-to-clear
  apb_write(RegIrqStatus, 32'h0);
  apb_read(RegIrqStatus, read_data);
  if (read_data[1] !== 1'b1) tb_error({what, ": CONFIG_ERROR cleared by a write of 0"});
  apb_write(RegIrqStatus, 32'h2);
  apb_read(RegIrqStatus, read_data);
  if (read_data[1] !== 1'b0) tb_error({what, ": CONFIG_ERROR not cleared by a write of 1"});
  wait_cycles(2);
  if (u_monitors.irq_o !== 1'b0) tb_error({what, ": irq_o high after the clear"});
endtask

task automatic expect_accepted(input logic [15:0] address, input logic [31:0] data,
                               input logic [31:0] mask);
  logic [31:0] read_data;
  bit error;
  int waits;
  apb_access(1'b1, address, data, 4'b1111, read_data, error, waits);
  if (error) tb_error($sformatf("write %04h data %08h refused", address, data));
  apb_read(address, read_data);
  if (read_data !== (data & mask))
    tb_error($sformatf("write %04h data %08h reads back %08h", address, data, read_data));
  apb_read(RegIrqStatus, read_data);
  if (read_data[1] !== 1'b0) tb_error($sformatf("write %04h data %08h set CONFIG_ERROR", address, data));
endtask

task automatic test_apb_errors();
  int unsigned response_checks;
  tb_set_budget(200000);
  refused_cases = 0;
  response_checks = u_monitors.response_checks;

  // UNMAPPED
  for (int i = 0; i < UnmappedCount; i++) begin
    expect_refused(1'b0, unmapped_addresses[i], 32'h0, 4'b0000, 1'b0);
    expect_refused(1'b1, unmapped_addresses[i], 32'h1, 4'b1111, 1'b0);
  end

  // READ-ONLY
  for (int i = 0; i < ReadOnlyCount; i++) expect_refused(1'b1, read_only_addresses[i], 32'h5A5A_A5A5, 4'b1111, 1'b1);

  // PARTIAL STROBES
  expect_refused(1'b1, RegCtrl, 32'h1, 4'b0001, 1'b1);
  expect_refused(1'b1, RegMaxFrame, 32'd2000, 4'b0011, 1'b1);
  expect_refused(1'b1, RegIrqEnable, 32'h3, 4'b0000, 1'b1);
  expect_refused(1'b1, class_register(1, RegCellLimits), 32'h0010_0004, 4'b1110, 1'b1);
  expect_refused(1'b1, class_register(6, RegClassMode), 32'h1, 4'b0111, 1'b1);

  // MAX_FRAME range
  expect_refused(1'b1, RegMaxFrame, 32'd63, 4'b1111, 1'b1);
  expect_refused(1'b1, RegMaxFrame, 32'd2049, 4'b1111, 1'b1);
  expect_refused(1'b1, RegMaxFrame, 32'd0, 4'b1111, 1'b1);
  expect_refused(1'b1, RegMaxFrame, 32'd4095, 4'b1111, 1'b1);
  expect_refused(1'b1, RegMaxFrame, 32'hFFFF_F03F, 4'b1111, 1'b1);
  expect_accepted(RegMaxFrame, 32'd64, 32'h0000_0FFF);
  expect_accepted(RegMaxFrame, 32'd2048, 32'h0000_0FFF);
  expect_accepted(RegMaxFrame, 32'hFFFF_F5F2, 32'h0000_0FFF);

  // CQF_PAIR with one class twice
  expect_refused(1'b1, RegCqfPair, 32'h0000_0331, 4'b1111, 1'b1);
  expect_refused(1'b1, RegCqfPair, 32'h0000_0001, 4'b1111, 1'b1);
  expect_refused(1'b1, RegCqfPair, 32'h0000_0771, 4'b1111, 1'b1);
  expect_accepted(RegCqfPair, 32'h0000_0330, 32'h0000_0771);
  expect_accepted(RegCqfPair, 32'h0000_0000, 32'h0000_0771);

  // CELL_LIMITS
  expect_refused(1'b1, class_register(0, RegCellLimits), 32'h0201_0000, 4'b1111, 1'b1);
  expect_refused(1'b1, class_register(0, RegCellLimits), 32'h0005_000A, 4'b1111, 1'b1);
  expect_refused(1'b1, class_register(4, RegCellLimits), 32'h03FF_0201, 4'b1111, 1'b1);
  expect_accepted(class_register(0, RegCellLimits), 32'h0200_012C, 32'h03FF_03FF);
  expect_refused(1'b1, class_register(1, RegCellLimits), 32'h0200_00D5, 4'b1111, 1'b1);
  expect_accepted(class_register(1, RegCellLimits), 32'h0200_00D4, 32'h03FF_03FF);
  expect_refused(1'b1, class_register(0, RegCellLimits), 32'h0200_0200, 4'b1111, 1'b1);
  expect_refused(1'b1, class_register(7, RegCellLimits), 32'h0200_0001, 4'b1111, 1'b1);
  expect_accepted(class_register(0, RegCellLimits), 32'h0200_0000, 32'h03FF_03FF);
  expect_accepted(class_register(1, RegCellLimits), 32'h0200_0000, 32'h03FF_03FF);

  // CLASS_MODE 5 to 7
  for (int mode = 5; mode <= 7; mode++)
    expect_refused(1'b1, class_register(3, RegClassMode), 32'h10 | 32'(mode), 4'b1111, 1'b1);
  expect_accepted(class_register(3, RegClassMode), 32'h0000_0014, 32'h0000_0017);
  expect_accepted(class_register(3, RegClassMode), 32'h0000_0000, 32'h0000_0017);

  apb_write(RegMaxFrame, 32'd1522);
  apb_write(RegIrqEnable, 32'h0);
  expect_equal("refused cases run", refused_cases, UnmappedCount * 2 + ReadOnlyCount + 22);
  if (u_monitors.response_checks - response_checks < 8 * refused_cases)
    tb_error("the monitor predicted fewer responses than the test made accesses");
  finish_test();
endtask

// Field rules of the gate list registers, checked without enabling the list.
task automatic test_apb_list_errors();
  tb_set_budget(200000);
  refused_cases = 0;
  expect_refused(1'b1, RegAdminListLen, 32'd0, 4'b1111, 1'b1);
  expect_refused(1'b1, RegAdminListLen, 32'd1025, 4'b1111, 1'b1);
  expect_refused(1'b1, RegAdminListLen, 32'd2047, 4'b1111, 1'b1);
  expect_accepted(RegAdminListLen, 32'd1024, 32'h0000_07FF);
  expect_accepted(RegAdminListLen, 32'd1, 32'h0000_07FF);
  expect_refused(1'b1, RegAdminCycleTime, 32'd0, 4'b1111, 1'b1);
  expect_accepted(RegAdminCycleTime, 32'd1, 32'hFFFF_FFFF);
  expect_accepted(RegAdminCycleTime, 32'd1000000, 32'hFFFF_FFFF);
  expect_refused(1'b1, RegAdminBaseNsec, 32'd1000000000, 4'b1111, 1'b1);
  expect_refused(1'b1, RegAdminBaseNsec, 32'h3FFF_FFFF, 4'b1111, 1'b1);
  expect_accepted(RegAdminBaseNsec, 32'd999999999, 32'h3FFF_FFFF);
  expect_accepted(RegAdminBaseNsec, 32'd0, 32'h3FFF_FFFF);

  // entries 0 and 1023 of the admin window
  expect_refused(1'b1, AdminWindowBase, 32'h0000_03FF, 4'b1111, 1'b0);
  expect_refused(1'b1, AdminWindowBase + 16'h4, 32'd31, 4'b1111, 1'b0);
  expect_refused(1'b1, AdminWindowBase + 16'h4, 32'd0, 4'b1111, 1'b0);
  expect_refused(1'b1, AdminWindowBase + 16'h1FF8, 32'h0000_0300, 4'b1111, 1'b0);
  expect_refused(1'b1, AdminWindowBase + 16'h1FFC, 32'd31, 4'b1111, 1'b0);
  expect_refused(1'b1, AdminWindowBase, 32'h0000_00FF, 4'b0111, 1'b0);
  expect_accepted(AdminWindowBase, 32'h0000_02A5, 32'h0000_03FF);
  expect_accepted(AdminWindowBase + 16'h4, 32'd32, 32'hFFFF_FFFF);
  expect_accepted(AdminWindowBase + 16'h1FF8, 32'h0000_015A, 32'h0000_03FF);
  expect_accepted(AdminWindowBase + 16'h1FFC, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  expect_equal("refused cases run", refused_cases, 12);
  finish_test();
endtask
