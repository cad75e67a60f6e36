// The random gate list test with steps while a change is pending, steps past the change time,
// backward steps to before the change time of the running list and phases with preemption active.
task automatic test_gate_random_steps();
  random_wide = 1'b1;
  test_gate_random();
endtask
