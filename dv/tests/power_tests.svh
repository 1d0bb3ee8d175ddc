  // power gating tests, dispatched from tb_top

  `include "../tests/test_pwr_common.svh"
  `include "../tests/test_pwr_monitor.svh"
  `include "../tests/test_pwr_gating.svh"
  `include "../tests/test_pwr_timeout.svh"
  `include "../tests/test_pwr_last_spare.svh"
  `include "../tests/test_pwr_pg2.svh"
  `include "../tests/test_pwr_retired_off.svh"
  `include "../tests/test_pwr_pace.svh"

  function automatic bit power_test_known(string name);
    return name inside {"pwr_gating", "pwr_timeout", "pwr_no_ack", "pwr_last_spare",
                        "pwr_pg2_fall", "pwr_retired_off", "pwr_pace_long", "pwr_pg5_pace"};
  endfunction

  // one process per test, as in tb_top
  task automatic run_power_test(string name);
    fork
      if (name == "pwr_gating") test_pwr_gating();
      if (name == "pwr_timeout") test_pwr_timeout();
      if (name == "pwr_no_ack") test_pwr_no_ack();
      if (name == "pwr_last_spare") test_pwr_last_spare();
      if (name == "pwr_pg2_fall") test_pwr_pg2_fall();
      if (name == "pwr_retired_off") test_pwr_retired_off();
      if (name == "pwr_pace_long") test_pwr_pace_long();
      if (name == "pwr_pg5_pace") test_pwr_pg5_pace();
    join
  endtask
