task automatic test_release_timing();
  int lengths [3] = '{60, 61, 1518};
  int unsigned first;
  longint latency;
  longint worst;
  int limit;
  tb_set_budget(400000);
  limit = StoreLatencyMax + TxLeadCycles;
  mac_ready_always();

  for (int rate = 3; rate >= 0; rate--) begin
    change_rate(rate);
    worst = 0;
    foreach (lengths[i]) begin
      // idle port: the wire of the previous frame is free long before the next arrives
      wait_cycles(frame_wire_cycles(1518, 0) + 2 * TxLeadCycles);
      first = sent_total();
      void'(fabric_frame(i + 2, lengths[i], tb_seed + 10 * rate + i));
      wait_drain(DrainTimeoutCycles);
      expect_equal($sformatf("rate %0d length %0d frames out", rate, lengths[i]), sent_total() - first, 1);
      latency = sent_port_time(first) - sent_tlast(first);
      if (latency > worst) worst = latency;
      $display("MEASURED release_timing: rate %0d, %0d bytes, %0d cycles from tlast to first word (limit %0d)",
               rate, lengths[i], latency, limit);
      if (latency > limit)
        tb_error($sformatf("rate %0d, %0d bytes: first word %0d cycles after tlast, limit %0d", rate,
                           lengths[i], latency, limit));
      if (latency <= TxLeadCycles)
        tb_error($sformatf("rate %0d, %0d bytes: first word %0d cycles after tlast, inside the lead",
                           rate, lengths[i], latency));
    end
    tb_info($sformatf("rate %0d: worst release latency %0d cycles", rate, worst));
  end
  change_rate(3);
  finish_test();
endtask
