// tests of control, multi-rate and recovery behaviour
task automatic ctrl_run(string name, output bit found);
  found = 1'b0;
endtask
