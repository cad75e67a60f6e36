// PREEMPTION HELPERS
localparam int PreemptClass = 1;
localparam int ExpressClass = 6;
localparam int ModeStrict = 0;
localparam int ModeGated = 3;
localparam int OpSetGates = 0;
localparam int OpHold = 1;
localparam int OpRelease = 2;

task automatic set_mode_preemptable(input int class_index, input int mode, input bit preemptable);
  apb_write(class_register(class_index, RegClassMode), {27'h0, preemptable, 1'b0, 3'(mode)});
endtask

task automatic preemption_on(input int add_frag);
  apb_write(RegAddFragSize, 32'(add_frag));
  apb_write(RegCtrl, 32'd1);
  mac_set_verified(1'b1);
  wait_cycles(2 * TxLeadCycles + 8);
endtask

function automatic int min_fragment(input int add_frag);
  return MinFabricBytes + 64 * add_frag;
endfunction

// ENCODER LOG
function automatic int frag_total();
  return u_mac.log_count;
endfunction

function automatic longint frag_port(input int index);
  return u_mac.log_port[index % u_mac.LogDepth];
endfunction

function automatic int frag_bytes(input int index);
  return u_mac.log_bytes[index % u_mac.LogDepth];
endfunction

function automatic bit frag_express(input int index);
  return u_mac.log_sideband[index % u_mac.LogDepth][6];
endfunction

function automatic bit frag_first(input int index);
  return u_mac.log_sideband[index % u_mac.LogDepth][5];
endfunction

function automatic bit frag_final(input int index);
  return u_mac.log_sideband[index % u_mac.LogDepth][0];
endfunction

function automatic int unsigned frag_tag(input int index);
  return u_mac.log_tag[index % u_mac.LogDepth];
endfunction

// Fragment sizes of one frame logged from `from` on, as "60 1440"
function automatic string fragment_sizes(input int unsigned tag, input int from);
  string sizes;
  sizes = "";
  // Icarus loses the string in a conditional expression, so this is an if
  for (int k = from; k < frag_total(); k++) begin
    if (frag_tag(k) != tag) continue;
    if (sizes == "") sizes = $sformatf("%0d", frag_bytes(k));
    else sizes = {sizes, $sformatf(" %0d", frag_bytes(k))};
  end
  return sizes;
endfunction

// Log index of fragment `nth` (from 0) of a frame, -1 if it is not there
function automatic int fragment_index(input int unsigned tag, input int nth, input int from);
  int seen;
  seen = 0;
  for (int k = from; k < frag_total(); k++) begin
    if (frag_tag(k) == tag) begin
      if (seen == nth) return k;
      seen++;
    end
  end
  return -1;
endfunction

function automatic bit frame_is_express(input int unsigned tag, input int from);
  int index;
  index = fragment_index(tag, 0, from);
  return index >= 0 && frag_express(index);
endfunction

task automatic expect_sizes(input string what, input int unsigned tag, input int from,
                            input string expected);
  string seen;
  seen = fragment_sizes(tag, from);
  if (expected == "") tb_error($sformatf("%s: no fragment sizes expected", what));
  if (seen != expected)
    tb_error($sformatf("%s: fragments \"%s\", expected \"%s\"", what, seen, expected));
endtask

// The frame at log index `later` starts after the last fragment of `tag` ended
task automatic expect_after(input string what, input int unsigned tag, input int unsigned later_tag,
                            input int from);
  int last;
  int later;
  last  = -1;
  for (int k = from; k < frag_total(); k++) if (frag_tag(k) == tag) last = k;
  later = fragment_index(later_tag, 0, from);
  if (last < 0 || later < 0) tb_error($sformatf("%s: frame missing from the encoder log", what));
  else if (later < last) tb_error($sformatf("%s: frame 0x%08h started before 0x%08h finished",
                                            what, later_tag, tag));
endtask

task automatic wait_fate(input int unsigned tag, input int fate, input int timeout_cycles);
  for (int i = 0; i < timeout_cycles && model_fate(tag) != fate; i++) wait_cycles(1);
  if (model_fate(tag) != fate)
    tb_error($sformatf("frame 0x%08h has fate %0d after %0d cycles, expected %0d", tag,
                       model_fate(tag), timeout_cycles, fate));
endtask

// Wait until the first fragment of a frame is on the wire
task automatic wait_on_wire(input int unsigned tag, input int timeout_cycles);
  for (int i = 0; i < timeout_cycles; i++) begin
    if (u_mac.in_fragment && u_mac.fragment_first_data == tag) return;
    wait_cycles(1);
  end
  tb_error($sformatf("frame 0x%08h did not start within %0d cycles", tag, timeout_cycles));
endtask

// A preemptable frame waits for its remainder
task automatic wait_preempted(input int unsigned tag, input int timeout_cycles);
  for (int i = 0; i < timeout_cycles; i++) begin
    if (u_mac.preempted_open && u_mac.preempt_tag == tag) return;
    wait_cycles(1);
  end
  tb_error($sformatf("frame 0x%08h was not preempted within %0d cycles", tag, timeout_cycles));
endtask

// GATE LIST
// Entries are written from index 0, the list starts at a base time of 0 and the change time is
// read back, so that the monitors know it.
int unsigned list_ctrl [16];
int unsigned list_interval [16];
int          list_length;
longint      preempt_change_ns;
longint      preempt_request_ns;

function automatic void list_entry(input int index, input int operation, input int gates,
                                   input int unsigned interval_ns);
  list_ctrl[index]     = 32'(operation) << 8 | 32'(gates);
  list_interval[index] = interval_ns;
  if (index + 1 > list_length) list_length = index + 1;
endfunction

task automatic list_install(input int unsigned cycle_ns);
  logic [31:0] low;
  logic [31:0] high;
  for (int i = 0; i < list_length; i++) begin
    apb_write(AdminWindowBase + 16'(8 * i), list_ctrl[i]);
    apb_write(AdminWindowBase + 16'(8 * i + 4), list_interval[i]);
  end
  apb_write(RegAdminListLen, 32'(list_length));
  apb_write(RegAdminCycleTime, cycle_ns);
  apb_write(RegAdminCycleExt, 32'd0);
  apb_write(RegAdminBaseNsec, 32'd0);
  apb_write(RegAdminBaseSecLo, 32'd0);
  apb_write(RegAdminBaseSecHi, 32'd0);
  preempt_request_ns = longint'(ptp_ns_now());
  apb_write(RegGateCtrl, 32'd3);

  // The change time is final once compilation is done, well inside 2,000 cycles for a short list
  wait_cycles(2000);
  read_register(16'h007C, low);
  read_register(16'h0080, high);
  preempt_change_ns = longint'({high, low});
  tb_info($sformatf("list of %0d entries, cycle %0d ns, change time %0d ns", list_length,
                    cycle_ns, preempt_change_ns));
  if (preempt_change_ns == 0) tb_error("CHANGE_TIME reads 0 after CONFIG_CHANGE");
  list_length = 0;
endtask

task automatic wait_until_ns_bounded(input longint at_ns, input int timeout_cycles);
  int waited;
  waited = 0;
  while (longint'(ptp_ns_now()) < at_ns && waited < timeout_cycles) begin
    wait_cycles(1);
    waited++;
  end
  if (waited >= timeout_cycles) tb_error($sformatf("time %0d ns not reached", at_ns));
endtask

// The gate model takes the change time only from a read made after the longest compilation
// (66 us), so the tests read it once more when that has passed.
task automatic list_confirm();
  logic [31:0] low;
  logic [31:0] high;
  wait_until_ns_bounded(preempt_request_ns + 67000, 100000);
  read_register(16'h007C, low);
  read_register(16'h0080, high);
  if (longint'({high, low}) != preempt_change_ns)
    tb_error($sformatf("CHANGE_TIME reads %0d ns, earlier %0d ns", longint'({high, low}),
                       preempt_change_ns));
endtask

// Time of day at a past or present cycle; the tests that use it never step the time
function automatic longint ns_at_cycle(input longint at_cycle);
  return longint'(ptp_ns_now()) - (longint'(tb_now()) - at_cycle) * ClockPs / 1000;
endfunction

// Express blocking bound of the specification's fragment rule in cycles: the wire time of the
// largest frame that cannot be cut, 119 + 64 x ADD_FRAG_SIZE fabric bytes, with its preamble,
// FCS and one interframe gap, less the one sample by which the express frame came too late.
function automatic int blocking_bound(input int rate, input int add_frag);
  return frame_wire_cycles(119 + 64 * add_frag, rate) - 1;
endfunction

// First cycle whose time of day is at or after an instant
function automatic longint first_cycle_at(input longint at_ns);
  longint at_cycle;
  at_cycle = longint'(tb_now());
  while (u_preempt_mon.ps_at(at_cycle - 1) >= at_ns * 1000) at_cycle--;
  while (u_preempt_mon.ps_at(at_cycle) < at_ns * 1000) at_cycle++;
  return at_cycle;
endfunction

// Keeps a preemptable class backlogged with long frames until an instant
task automatic backlog_until(input int class_index, input longint until_ns, input int depth);
  while (longint'(ptp_ns_now()) < until_ns) begin
    if (queue_count[class_index] < depth && fabric_pending() == 0)
      void'(fabric_frame(class_index, 1500, $urandom));
    wait_cycles(1);
  end
endtask
