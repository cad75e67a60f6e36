`timescale 1ps / 1ps

module tul_tb_apb
  import tul_tb_pkg::*;
(
  input  logic        clk_i,
  output logic        psel_o,
  output logic        penable_o,
  output logic        pwrite_o,
  output logic [15:0] paddr_o,
  output logic [31:0] pwdata_o,
  output logic [3:0]  pstrb_o,
  output logic [2:0]  pprot_o,
  input  logic        pready_i,
  input  logic [31:0] prdata_i,
  input  logic        pslverr_i
);

  // {error check, data check, expected error, write, strb, addr, wdata}
  localparam int RequestBits = 1 + 1 + 1 + 1 + 4 + 16 + 32;
  localparam int BitWrite    = 52;
  localparam int BitExpErr   = 53;
  localparam int BitCheckData = 54;
  localparam int BitCheckErr = 55;
  localparam int Slots       = 256;
  localparam int TimeoutWaits = 100000;

  logic [RequestBits-1:0] requests[$];
  int                     posted = 0;
  int                     completed = 0;
  logic [31:0]            result_data  [Slots];
  bit                     result_err   [Slots];
  int                     result_waits [Slots];
  int                     waits = 0;
  bit                     in_access = 1'b0;
  bit                     in_setup = 1'b0;
  bit                     start_in_reset = 1'b0;  // begin the setup phase while pready_o is low

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  function automatic int post(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit exp_err, input bit auto_check,
                              input bit err_check = 1'b1);
    requests.push_back({err_check, auto_check, exp_err, write, strb, addr, data});
    posted++;
    return posted;
  endfunction

  function automatic bit idle();
    return requests.size() == 0 && !in_setup && !in_access;
  endfunction

  task automatic access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, input bit exp_err, input bit auto_check,
                        input bit err_check, output logic [31:0] rdata, output bit err,
                        output int wait_states);
    int ticket;
    ticket = post(write, addr, wdata, strb, exp_err, auto_check, err_check);
    while (completed < ticket) @(posedge clk_i);
    rdata       = result_data[ticket % Slots];
    err         = result_err[ticket % Slots];
    wait_states = result_waits[ticket % Slots];
  endtask

  // DRIVE
  always @(negedge clk_i) begin
    logic [RequestBits-1:0] request;
    if (in_setup) begin
      penable_o = 1'b1;
      in_setup  = 1'b0;
      in_access = 1'b1;
      waits     = 0;
    end else if (!in_access) begin
      psel_o    = 1'b0;
      penable_o = 1'b0;
      if (requests.size() > 0 && (pready_i || start_in_reset)) begin
        request   = requests[0];
        psel_o    = 1'b1;
        pwrite_o  = request[BitWrite];
        pstrb_o   = request[51:48];
        paddr_o   = request[47:32];
        pwdata_o  = request[31:0];
        pprot_o   = 3'($urandom);
        in_setup  = 1'b1;
      end
    end
  end

  // SAMPLE
  always @(posedge clk_i) begin
    logic [RequestBits-1:0] request;
    if (in_access) begin
      if (pready_i) begin
        request   = requests.pop_front();
        completed++;
        result_data[completed % Slots]  = prdata_i;
        result_err[completed % Slots]   = pslverr_i;
        result_waits[completed % Slots] = waits;
        in_access = 1'b0;
        if (request[BitCheckErr] && pslverr_i != request[BitExpErr]) begin
          tb_error($sformatf("APB %s 0x%04h: PSLVERR %0d, test expected %0d",
                             request[BitWrite] ? "write" : "read", request[47:32], pslverr_i,
                             request[BitExpErr]));
        end
        ev_apb_valid      = 1'b1;
        ev_apb_write      = request[BitWrite];
        ev_apb_addr       = request[47:32];
        ev_apb_wdata      = request[31:0];
        ev_apb_strb       = request[51:48];
        ev_apb_rdata      = prdata_i;
        ev_apb_err        = pslverr_i;
        ev_apb_exp_err    = request[BitExpErr];
        ev_apb_check_read = request[BitCheckData];
      end else begin
        waits++;
        if (waits == TimeoutWaits) begin
          tb_error($sformatf("APB access to 0x%04h not ready after %0d cycles", paddr_o, waits));
        end
      end
    end
  end

endmodule
