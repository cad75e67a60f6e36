task automatic test_preempt_random();
  int frames;
  int cuts;
  int express_count;
  int preempt_count;
  int cls;
  bit preemptable [ClassCount];
  tb_set_budget(6000000);
  if (!$value$plusargs("frames=%d", frames)) frames = 300;

  // Classes 0 to 3 preemptable, 4 to 7 express, except that each rate swaps one pair
  for (int rate = 3; rate >= 0; rate--) begin
    mac_set_rate(rate);
    for (int c = 0; c < ClassCount; c++) begin
      preemptable[c] = (c < 4) != (c == rate || c == 7 - rate);
      set_mode_preemptable(c, ModeStrict, preemptable[c]);
    end
    preemption_on(int'($urandom % 4));
    cuts          = u_mac.cut_count;
    express_count = 0;
    preempt_count = 0;
    mac_ready_random(10);
    fabric_set_gaps(int'($urandom % 40));
    for (int i = 0; i < frames; i++) begin
      cls = int'($urandom % ClassCount);
      if (preemptable[cls]) preempt_count++;
      else express_count++;
      void'(fabric_frame(cls, preemptable[cls] ? 60 + int'($urandom % 1459) : 60 + int'($urandom % 300),
                         $urandom));
      if (i % 25 == 24) fabric_wait_idle();
      if (i % 100 == 99) wait_drain(400000);
    end
    wait_drain(400000);
    mac_ready_always();
    fabric_set_gaps(0);
    tb_info($sformatf("rate %0d: %0d preemptable and %0d express frames, %0d cuts", rate,
                      preempt_count, express_count, u_mac.cut_count - cuts));
    if (u_mac.cut_count == cuts) tb_error($sformatf("rate %0d: no frame was cut", rate));
  end
  if (u_preempt_mon.express_cuts == 0) tb_error("no cut was followed by its express frame");
  finish_test();
endtask
