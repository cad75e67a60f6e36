// Reset values of the global and gate list registers: offset, value, bits compared.
localparam int GlobalResetCount = 30;
logic [15:0] reset_offsets [GlobalResetCount] = '{
  16'h0000, 16'h0004, 16'h0008, 16'h000C, 16'h0010, 16'h0014, 16'h0018, 16'h001C, 16'h0020,
  16'h0024, 16'h0028, 16'h002C, 16'h0030, 16'h0040, 16'h0044, 16'h0048, 16'h004C, 16'h0050,
  16'h0054, 16'h0058, 16'h005C, 16'h0060, 16'h0064, 16'h0068, 16'h006C, 16'h0070, 16'h0074,
  16'h0078, 16'h007C, 16'h0080
};
logic [31:0] reset_values [GlobalResetCount] = '{
  32'h5453_4E31, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'd1522, 32'h0, 32'h0,
  32'd512, 32'h0, 32'h0, 32'h0, 32'h0, 32'hFF, 32'd1, 32'd1000000, 32'h0,
  32'h0, 32'h0, 32'h0, 32'hFF, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0,
  32'h0, 32'h0, 32'h0
};

// HOLD_ADVANCE and RELEASE_ADVANCE have no reset value, only their unused bits are compared.
function automatic logic [31:0] reset_mask(input logic [15:0] offset);
  if (offset == RegHoldAdvance || offset == RegReleaseAdvance) return 32'hFFFF_0000;
  return 32'hFFFF_FFFF;
endfunction

task automatic expect_reset_read(input logic [15:0] address, input logic [31:0] value,
                                 input logic [31:0] mask, input string phase);
  logic [31:0] read_data;
  bit error;
  int waits;
  apb_access(1'b0, address, 32'h0, 4'b0000, read_data, error, waits);
  if (error) tb_error($sformatf("%s: read of %04h refused", phase, address));
  else if ((read_data & mask) !== (value & mask))
    tb_error($sformatf("%s: %04h reads %08h, reset value %08h (mask %08h)", phase, address,
                       read_data, value, mask));
endtask

task automatic check_reset_values(input string phase);
  logic [31:0] status;
  for (int i = 0; i < GlobalResetCount; i++) begin
    if (reset_offsets[i] == RegStatus) begin
      status = {26'h0, u_monitors.mac_link_rate_i, 1'b0, u_monitors.mac_verified_i, 2'b00};
      expect_reset_read(RegStatus, status, 32'hFFFF_FFFF, phase);
    end else begin
      expect_reset_read(reset_offsets[i], reset_values[i], reset_mask(reset_offsets[i]), phase);
    end
  end
  expect_reset_read(RegChangeErrors, 32'h0, 32'hFFFF_FFFF, phase);
  for (int c = 0; c < ClassCount; c++) begin
    for (int offset = 0; offset <= 'h38; offset += 4) begin
      expect_reset_read(class_register(c, 16'(offset)), offset == 'h08 ? 32'h0200_0000 : 32'h0,
                        32'hFFFF_FFFF, $sformatf("%s class %0d", phase, c));
    end
  end
endtask

task automatic test_reg_reset_values();
  logic [31:0] read_data;
  tb_set_budget(200000);
  check_reset_values("first reset");

  // counters, error state and every writable register away from reset
  void'(fabric_frame(1, 100, tb_seed));
  void'(fabric_frame(2, 40, tb_seed + 1));
  fabric_word(32'h0BAD_0BAD, 4'b1111, 1'b1, 4'b0000);
  wait_drain(DrainTimeoutCycles);
  apb_read(16'h0034, read_data, 1'b1);
  apb_write(RegCtrl, 32'h1);
  apb_write(RegIrqEnable, 32'h3);
  apb_write(RegMaxFrame, 32'd2000);
  apb_write(RegAddFragSize, 32'h2);
  apb_write(RegCqfPair, 32'h0000_0231);
  apb_write(RegAdminGateStates, 32'h5A);
  apb_write(RegAdminListLen, 32'd7);
  apb_write(RegAdminCycleTime, 32'd5000);
  apb_write(RegAdminCycleExt, 32'd100);
  apb_write(RegAdminBaseNsec, 32'd123);
  apb_write(RegAdminBaseSecLo, 32'd9);
  apb_write(RegAdminBaseSecHi, 32'd1);
  for (int c = 0; c < ClassCount; c++) begin
    apb_write(class_register(c, RegClassMode), 32'h11);
    apb_write(class_register(c, RegIdleSlope), 32'h12345);
    set_cell_limits(c, c, 100);
  end
  apb_write(RegGateCtrl, 32'h1);
  wait_cycles(20);

  reset_dut(10);
  check_reset_values("second reset");
  finish_test();
endtask
