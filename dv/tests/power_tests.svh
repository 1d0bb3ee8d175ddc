  // power gating tests, dispatched from tb_top

  function automatic bit power_test_known(string name);
    return 1'b0;
  endfunction

  task automatic run_power_test(string name);
  endtask
