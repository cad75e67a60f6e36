`timescale 1ps / 1ps

module tul_tb_fabric
  import tul_tb_pkg::*;
(
  input  logic        clk_i,
  output logic        tvalid_o,
  input  logic        tready_i,
  output logic [31:0] tdata_o,
  output logic [3:0]  tkeep_o,
  output logic        tlast_o,
  output logic [3:0]  tuser_o
);

  // {frame begin, last, user, keep, data}
  localparam int WordBits = 1 + 1 + 4 + 4 + 32;

  logic [WordBits-1:0] words[$];
  int unsigned         next_tag = 1;
  int                  gap_percent = 0;
  bit [31:0]           pattern = '1;
  int                  idle_min = 0;
  int                  idle_max = 0;
  int                  idle_left = 0;
  bit                  idle_done = 1'b0;
  bit                  presenting = 1'b0;
  longint              accepted_words = 0;
  longint              accepted_frames = 0;

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    tkeep_o  = '0;
    tlast_o  = 1'b0;
    tuser_o  = '0;
  end

  // QUEUEING
  function automatic void push_word(input bit first, input bit last, input logic [3:0] user,
                                    input logic [3:0] keep, input logic [31:0] data);
    words.push_back({first, last, user, keep, data});
  endfunction

  function automatic int queue_frame(input int cls, input int len, input int unsigned seed,
                                     input fab_opt_t opt);
    int          word_count;
    int          sent_words;
    int unsigned tag;
    int unsigned sub_tag;
    int          base;
    int          index;
    logic [31:0] data;
    logic [3:0]  keep;
    logic [3:0]  user;
    bit          last;

    if (len < 1 || cls < 0 || cls >= ClassCount) begin
      tb_error($sformatf("fabric_frame: class %0d length %0d out of range", cls, len));
      return 0;
    end
    tag = next_tag++;
    sub_tag = 0;
    if (opt.extra_start_word > 0) sub_tag = next_tag++;

    word_count = (len + 3) / 4;
    sent_words = word_count;
    if (opt.abort_after_words > 0 && opt.abort_after_words < word_count) begin
      sent_words = opt.abort_after_words;
    end

    for (int w = 0; w < sent_words; w++) begin
      base = (opt.extra_start_word > 0 && w >= opt.extra_start_word) ? 4 * opt.extra_start_word : 0;

      // Data, garbage outside the frame
      // The tag bytes of word 0 are kept even past the end of a runt, so that a frame of under
      // four bytes can still be told apart.
      for (int b = 0; b < 4; b++) begin
        index = 4 * w + b;
        if (index >= len && index >= 4) data[8*b+:8] = 8'($urandom);
        else if (base > 0) data[8*b+:8] = payload_byte(sub_tag, cls, len - base, seed,
                                                       index - base);
        else data[8*b+:8] = payload_byte(tag, cls, len, seed, index);
      end

      last = (w == word_count - 1);
      keep = last ? keep_for_bytes(len - 4 * w) : 4'b1111;
      if (w == opt.bad_keep_word) keep = opt.bad_keep;

      user[2:0] = opt.noisy_class ? 3'($urandom) : 3'(cls);
      user[3]   = (w == 0 && !opt.no_start) || (w == opt.extra_start_word && w > 0);
      if (user[3]) user[2:0] = 3'(cls);

      push_word(w == 0, last, user, keep, data);
    end
    return int'(tag);
  endfunction

  function automatic void queue_word(input logic [31:0] data, input logic [3:0] keep,
                                     input bit last, input logic [3:0] user);
    push_word(user[3], last, user, keep, data);
  endfunction

  function automatic void flush();
    logic [WordBits-1:0] held;
    if (presenting) begin
      held = words[0];
      words.delete();
      words.push_back(held);
    end else begin
      words.delete();
    end
  endfunction

  function automatic int pending();
    return words.size();
  endfunction

  // DRIVE
  always @(negedge clk_i) begin
    logic [WordBits-1:0] word;
    bit                  allow;
    if (!presenting) begin
      tvalid_o = 1'b0;
      if (words.size() > 0) begin
        word = words[0];
        allow = 1'b1;

        // Idle cycles ahead of a frame
        if (word[WordBits-1] && !idle_done) begin
          idle_left = (idle_max > idle_min) ? idle_min + int'($urandom % (idle_max - idle_min + 1))
                                            : idle_min;
          idle_done = 1'b1;
        end
        if (idle_left > 0) begin
          idle_left--;
          allow = 1'b0;
        end
        if (gap_percent > 0 && int'($urandom % 100) < gap_percent) allow = 1'b0;
        if (!pattern[5'(tb_now() + 1)]) allow = 1'b0;

        if (allow) begin
          tvalid_o   = 1'b1;
          tdata_o    = word[31:0];
          tkeep_o    = word[35:32];
          tuser_o    = word[39:36];
          tlast_o    = word[40];
          presenting = 1'b1;
        end
      end
    end
  end

  // SAMPLE
  always @(posedge clk_i) begin
    logic [WordBits-1:0] word;
    if (tvalid_o && tready_i) begin
      word = words.pop_front();
      presenting   = 1'b0;
      idle_done    = 1'b0;
      ev_fab_valid = 1'b1;
      ev_fab_data  = tdata_o;
      ev_fab_keep  = tkeep_o;
      ev_fab_last  = tlast_o;
      ev_fab_user  = tuser_o;
      accepted_words++;
      if (tlast_o) accepted_frames++;
    end
  end

endmodule
