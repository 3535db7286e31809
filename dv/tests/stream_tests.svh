task automatic run_stream_test(string name);
  run_miss_test(name);
endtask
