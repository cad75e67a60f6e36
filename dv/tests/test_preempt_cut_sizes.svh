// Fabric lengths around the cut rules, as a step above 119 + 64 x ADD_FRAG_SIZE
function automatic int cut_case_length(input int index, input int add_frag);
  case (index)
    0: return 119 + 64 * add_frag;
    1: return 120 + 64 * add_frag;
    2: return 123 + 64 * add_frag;
    default: return 124 + 64 * add_frag;
  endcase
endfunction

task automatic test_preempt_cut_sizes();
  int unsigned preempt_tag;
  int unsigned express_tag;
  int          length;
  int          first;
  int          from;
  int          cut;
  int          express_index;
  string       expected;
  tb_set_budget(3000000);

  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  for (int rate = 0; rate < 4; rate++) begin
    for (int add_frag = 0; add_frag < 4; add_frag++) begin

      // At 10 Gb/s the express frame is stored too late for a 60-byte first fragment
      if (rate == 3 && add_frag == 0) continue;
      mac_set_rate(rate);
      preemption_on(add_frag);

      // Each preemptable frame is followed on the fabric by a 60-byte express frame, which is
      // stored while the first fragment is still short of its minimum.
      for (int k = 0; k < 4; k++) begin
        length      = cut_case_length(k, add_frag);
        first       = min_fragment(add_frag);
        from        = frag_total();
        preempt_tag = fabric_frame(PreemptClass, length, $urandom);
        express_tag = fabric_frame(ExpressClass, 60, $urandom);
        wait_drain(200000);
        if (k == 0) expected = $sformatf("%0d", length);
        else expected = $sformatf("%0d %0d", first, length - first);
        expect_sizes($sformatf("rate %0d ADD_FRAG_SIZE %0d length %0d", rate, add_frag, length),
                     preempt_tag, from, expected);

        // The express frame leaves as soon as the first fragment and its gap are through
        cut           = fragment_index(preempt_tag, 0, from);
        express_index = fragment_index(express_tag, 0, from);
        if (cut >= 0 && express_index >= 0)
          expect_equal($sformatf("rate %0d ADD_FRAG_SIZE %0d length %0d express port time", rate,
                                 add_frag, length), frag_port(express_index),
                       frag_port(cut) + frame_wire_cycles(frag_bytes(cut), rate));
        if (cut >= 0 && express_index != cut + 1)
          tb_error($sformatf("rate %0d length %0d: express frame is not next after the first fragment",
                             rate, length));
      end
      tb_info($sformatf("rate %0d ADD_FRAG_SIZE %0d: four lengths checked", rate, add_frag));
    end
  end
  if (u_preempt_mon.express_cuts == 0) tb_error("the monitor saw no cut followed by its express frame");
  finish_test();
endtask
