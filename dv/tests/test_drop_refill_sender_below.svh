// Classes 3 and 4 drop 30 heads each while class 1 sends a 61, a 1,510 and a 124-byte frame.
task automatic test_drop_refill_sender_below();
  drop_refill_case(1, 3, 4, 8'hE5, 8'hE7);
endtask
