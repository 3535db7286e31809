// Miss path: primary and secondary misses, store misses, full queues, evictions

task automatic run_miss_test(string name);
  case (name)
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
