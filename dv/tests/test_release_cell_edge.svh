task automatic test_release_cell_edge();
  // Last words at word index 32 and 64, so the tlast word needs a cell of its own
  int lengths [4] = '{129, 132, 257, 260};
  int unsigned first;
  longint latency;
  int limit;
  tb_set_budget(400000);
  limit = StoreLatencyMax + TxLeadCycles;
  mac_ready_always();

  for (int rate = 3; rate >= 0; rate--) begin
    change_rate(rate);
    foreach (lengths[i]) begin
      wait_cycles(frame_wire_cycles(1518, 0) + 2 * TxLeadCycles);
      first = sent_total();
      void'(fabric_frame(i + 2, lengths[i], tb_seed + 10 * rate + i));
      wait_drain(DrainTimeoutCycles);
      expect_equal($sformatf("rate %0d length %0d frames out", rate, lengths[i]),
                   sent_total() - first, 1);
      latency = sent_port_time(first) - sent_tlast(first);
      $display("MEASURED release_cell_edge: rate %0d, %0d bytes, %0d cycles from tlast to first word (limit %0d)",
               rate, lengths[i], latency, limit);
      if (latency > limit)
        tb_error($sformatf("rate %0d, %0d bytes: first word %0d cycles after tlast, limit %0d", rate,
                           lengths[i], latency, limit));
    end
  end
  change_rate(3);
  finish_test();
endtask
