// length code of every channel and the active march control against what is in force
task automatic zoom_check_in_force(input string what, input int length_code,
                                   input int unsigned march_ctrl);
  int unsigned data;
  for (int channel = 0; channel < NumChannels; channel++) begin
    rd(ch_reg("STATE", channel), data);
    if (pcs_model_open_length(channel) != 1024 << length_code) begin
      tb_error($sformatf(
               "%s: the model's open slot of channel %0d has %0d bins, expected %0d",
               what,
               channel,
               pcs_model_open_length(
                   channel
               ),
               1024 << length_code
               ));
    end
    if (get_field(data, "PCS_CH_STATE_LENGTH") != length_code) begin
      tb_error($sformatf(
               "%s: CH_STATE[%0d] shows length code %0d, expected %0d",
               what,
               channel,
               get_field(
                   data, "PCS_CH_STATE_LENGTH"
               ),
               length_code
               ));
    end
  end
  rd(hdr("PCS_ACTIVE_MARCH_CTRL_OFFSET"), data);
  if (data != march_ctrl) begin
    tb_error($sformatf("%s: ACTIVE_MARCH_CTRL 0x%08x, expected 0x%08x", what, data, march_ctrl));
  end
endtask

task automatic test_zoom_zm3();
  int unsigned data;
  int unsigned staged_ctrl = 32'h0000_0100;
  int slot_length = 6000;

  init_roles();
  reset_and_init();
  configure_channels('1, hdr("PCS_LENGTH_4096"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    int start = $urandom_range(20000, 4000);
    write_map(channel, bin_map_value(2, 1'b1, 1, start));
    zoom_targets(channel, start + 500, 60, 150, 600);
    tdc.set_mode(channel, ModeTarget, 200);
    axis.follow[channel] = 1'b1;
  end
  axis.always_ready();
  begin_slots(cycle + 20, slot_length, 1'b0, 100);
  zoom_host_start();
  wait_cycles(2 * slot_length);

  // another agent stages a march program and a length change and does not commit them
  wr(march_elem_reg(0), 32'h0000_00a0);
  wr(march_elem_reg(1), 32'h0000_0320);
  wr(hdr("PCS_MARCH_CTRL_OFFSET"), staged_ctrl);
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(1'b1, hdr("PCS_LENGTH_1024")));
  end
  for (int slot = 0; slot < 6; slot++) begin
    wait_cycles(slot_length);
    zoom_check_in_force($sformatf("zoom_zm3 slot %0d, staged", slot), hdr("PCS_LENGTH_4096"), hdr(
                        "PCS_MARCH_CTRL_RESET"));
    rd(hdr("PCS_COMMIT_PENDING_OFFSET"), data);
    if (data != 0) tb_error($sformatf("COMMIT_PENDING 0x%04x with no commit written", data));
    rd(hdr("PCS_STATUS_OFFSET"), data);
    if (get_field(data, "PCS_STATUS_GLOBAL_PENDING", 1)) begin
      tb_error("STATUS.global_pending set with no commit written");
    end
  end

  // its own commit puts both in force at the next boundaries, and the windows go on moving
  wr(hdr("PCS_COMMIT_OFFSET"), (1 << NumChannels) - 1);
  wait_cycles(2 * slot_length);
  zoom_check_in_force("zoom_zm3 committed", hdr("PCS_LENGTH_1024"), staged_ctrl);
  wait_cycles(2 * slot_length);
  zoom_host_stop();
  flush();
  zoom_final_checks("zoom_zm3");
  $display("zoom_zm3: %0d window writes by the host while the staged values waited",
           zoom_host_writes);
  if (zoom_host_writes < 6 * NumChannels) begin
    tb_error($sformatf("the host moved the windows only %0d times", zoom_host_writes));
  end
  zoom_require("zoom_zm3", ZoomMapChanges, 6 * NumChannels);
endtask
