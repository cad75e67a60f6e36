// CREDIT ARITHMETIC
// Credit in 2^-20 bit, as CREDIT_HI and CREDIT_LO hold it
localparam longint CreditOne = 64'd1 << 20;

// Increment per cycle of an IDLE_SLOPE value: 32f, 16f and 8f bits, 3.2f rounded to 2^-20 bit
function automatic longint rule_increment(input logic [19:0] slope, input int rate);
  case (rate)
    3: return longint'(slope) * 32;
    2: return longint'(slope) * 16;
    1: return longint'(slope) * 8;
    default: return (longint'(slope) * 32 + 5) / 10;
  endcase
endfunction

// Charge per cycle of a fragment sent at 10, 5 and 2.5 Gb/s
function automatic longint rule_charge_per_cycle(input int rate);
  return longint'(wire_units_per_cycle(2'(rate))) * 8 * CreditOne / 10;
endfunction

function automatic real credit_to_bits(input longint value);
  return real'(value) / real'(CreditOne);
endfunction

// CREDIT READS
// CREDIT_HI, CREDIT_LO, CREDIT_HI until both high halves agree, with the cycle of the CREDIT_LO
// access. The credit monitor compares each read with its model as well.
task automatic read_credit_at(input int class_index, output longint value, output longint at_cycle);
  logic [31:0] high_first;
  logic [31:0] low;
  logic [31:0] high_second;
  for (int attempt = 0; attempt < 4; attempt++) begin
    apb_read(class_register(class_index, RegCreditHi), high_first);
    apb_read(class_register(class_index, RegCreditLo), low);
    at_cycle = u_monitors.last_apb_cycle;
    apb_read(class_register(class_index, RegCreditHi), high_second);
    if (high_first == high_second) break;
  end
  if (high_first != high_second)
    tb_error($sformatf("class %0d CREDIT_HI never read the same twice around CREDIT_LO", class_index));
  value = longint'({{24{high_second[7]}}, high_second[7:0], low});
endtask

// Seen and expected credit in 2^-20 bit, reported in bits
task automatic expect_credit(input string what, input longint seen, input longint expected,
                             input longint tolerance);
  longint difference;
  difference = seen - expected;
  tb_info($sformatf("%s: %0.6f bits, expected %0.6f bits (tolerance %0.6f)", what,
                    credit_to_bits(seen), credit_to_bits(expected), credit_to_bits(tolerance)));
  if (difference > tolerance || difference < -tolerance)
    tb_error($sformatf("%s: credit %0.6f bits, expected %0.6f bits, off by %0.6f bits", what,
                       credit_to_bits(seen), credit_to_bits(expected), credit_to_bits(difference)));
endtask

// Fragments of a frame in the encoder log from index `from` on
function automatic int fragment_count(input int unsigned tag, input int from);
  int count;
  count = 0;
  for (int k = from; k < frag_total(); k++) if (frag_tag(k) == tag) count++;
  return count;
endfunction

task automatic expect_fragments(input string what, input int unsigned tag, input int from,
                              input int fragments);
  if (fragment_count(tag, from) != fragments)
    tb_error($sformatf("%s: frame sent as fragments \"%s\", expected %0d fragments", what,
                       fragment_sizes(tag, from), fragments));
endtask
