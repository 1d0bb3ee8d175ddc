  // power gating tests, dispatched from tb_top

  `include "../tests/test_pwr_common.svh"
  `include "../tests/test_pwr_monitor.svh"
  `include "../tests/test_pwr_gating.svh"
  `include "../tests/test_pwr_timeout.svh"
  `include "../tests/test_pwr_last_spare.svh"
  `include "../tests/test_pwr_pg2.svh"
  `include "../tests/test_pwr_retired_off.svh"
  `include "../tests/test_pwr_pace.svh"
  `include "../tests/test_pwr_edge.svh"
  `include "../tests/test_pwr_wake_fail.svh"
  `include "../tests/test_pwr_pg4.svh"
  `include "../tests/test_pwr_live_toggle.svh"
  `include "../tests/test_pwr_reset.svh"
  `include "../tests/test_pwr_stress.svh"
  `include "../tests/test_pwr_cam_retire.svh"

  function automatic bit power_test_known(string name);
    return name inside {"pwr_gating", "pwr_timeout", "pwr_no_ack", "pwr_last_spare", "pwr_pg2_fall",
                        "pwr_pg2_rise", "pwr_alarm", "pwr_retired_off", "pwr_pace_long", "pwr_pg5_pace",
                        "pwr_wake_edge", "pwr_pg1_stall", "pwr_wake_fail_cam", "pwr_wake_fail_retire",
                        "pwr_pg4_ue", "pwr_pg4_off", "pwr_live_toggle", "pwr_reset", "pwr_stress",
                        "pwr_cam_retire"};
  endfunction

  // one process per test, as in tb_top
  task automatic run_power_test(string name);
    fork
      if (name == "pwr_gating") test_pwr_gating();
      if (name == "pwr_timeout") test_pwr_timeout();
      if (name == "pwr_no_ack") test_pwr_no_ack();
      if (name == "pwr_last_spare") test_pwr_last_spare();
      if (name == "pwr_pg2_fall") test_pwr_pg2_fall();
      if (name == "pwr_pg2_rise") test_pwr_pg2_rise();
      if (name == "pwr_alarm") test_pwr_alarm();
      if (name == "pwr_retired_off") test_pwr_retired_off();
      if (name == "pwr_pace_long") test_pwr_pace_long();
      if (name == "pwr_pg5_pace") test_pwr_pg5_pace();
      if (name == "pwr_wake_edge") test_pwr_wake_edge();
      if (name == "pwr_pg1_stall") test_pwr_pg1_stall();
      if (name == "pwr_wake_fail_cam") test_pwr_wake_fail_cam();
      if (name == "pwr_wake_fail_retire") test_pwr_wake_fail_retire();
      if (name == "pwr_pg4_ue") test_pwr_pg4_ue();
      if (name == "pwr_pg4_off") test_pwr_pg4_off();
      if (name == "pwr_live_toggle") test_pwr_live_toggle();
      if (name == "pwr_reset") test_pwr_reset();
      if (name == "pwr_stress") test_pwr_stress();
      if (name == "pwr_cam_retire") test_pwr_cam_retire();
    join
  endtask
