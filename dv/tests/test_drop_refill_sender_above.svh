// Classes 3 and 4 drop 30 heads each while class 7 sends a 61, a 1,510 and a 124-byte frame.
task automatic test_drop_refill_sender_above();
  drop_refill_case(7, 3, 4, 8'h67, 8'h87);
endtask
