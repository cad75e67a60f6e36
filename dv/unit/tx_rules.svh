  // RATE TABLES
  function automatic int slot_of(int rate);
    case (rate)
      0: return 10;
      1: return 4;
      2: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic int units_of(int rate);
    case (rate)
      0: return 4;
      1: return 10;
      2: return 20;
      default: return 40;
    endcase
  endfunction

  function automatic int deci_of(int rate);
    case (rate)
      0: return 80;
      1: return 32;
      2: return 16;
      default: return 8;
    endcase
  endfunction

  // Cycles a fragment of D data bytes holds the wire, overhead and gap included
  function automatic int wire_cycles(int bytes, int rate);
    return ((bytes + 24) * 10 + units_of(rate) - 1) / units_of(rate);
  endfunction

  function automatic int words_of(int length);
    return (length + 3) / 4;
  endfunction

  function automatic logic [3:0] last_keep(int length);
    case (length % 4)
      1: return 4'b0001;
      2: return 4'b0011;
      3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  // CLOCK, RESET, CYCLE COUNT
  logic clk;
  logic rst_n;
  int   cyc;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cyc > MaxCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cyc);
      $finish;
    end
  end

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic fail(input string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cyc, msg);
    if (errors >= ErrorLimit) begin
      $display("ERROR: stopped after %0d errors", errors);
      $finish;
    end
  endtask
