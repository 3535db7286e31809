task automatic run_error_test(string name);
  run_stream_test(name);
endtask
