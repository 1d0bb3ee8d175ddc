module pcs_regs_commit
  import pcs_pkg::*;
  import pcs_regs_pkg::*;
#(
    parameter int unsigned NumChannels = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // shadow registers
    input logic [NumChannels-1:0] shadow_enable_i,
    input hist_len_e [NumChannels-1:0] shadow_length_i,
    input global_cfg_t shadow_global_i,

    // bin maps as written, outside the commit
    input bin_map_t [NumChannels-1:0] bin_map_i,

    // commit write, in its completion cycle
    input logic commit_i,
    input logic [NumChannels-1:0] commit_mask_i,

    // status
    output logic [NumChannels-1:0] pending_o,
    output logic global_pending_o,
    output global_cfg_t active_global_o,

    pcs_cfg_if.regs cfg
);

  localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  logic [NumChannels-1:0] pending_q;
  logic [NumChannels-1:0] active_enable_q;
  hist_len_e [NumChannels-1:0] active_length_q;
  logic [NumChannels-1:0] next_enable_q;
  hist_len_e [NumChannels-1:0] next_length_q;
  bin_map_t [NumChannels-1:0] next_map_q;

  logic global_pending_q;
  logic global_pending_seen_q;
  logic global_recent_q;
  logic [NumChannels-1:0] recent_commit_q;
  logic [ChannelIndexWidth-1:0] global_channel_q;
  global_cfg_t global_next_q;
  global_cfg_t global_active_q;

  logic [ChannelIndexWidth-1:0] lowest_channel;
  logic commit_nonzero;

  // lowest channel of the mask
  always_comb begin
    lowest_channel = '0;
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (commit_mask_i[channel]) begin
        lowest_channel = ChannelIndexWidth'(channel);
      end
    end
  end

  assign commit_nonzero = commit_i && (commit_mask_i != '0);

  // per-channel pending copy
  // next_*_q is what a boundary in the following cycle applies, so a write completing in
  // cycle c reaches boundaries whose slot start is in cycle c+1 or later. a commit in the
  // cycle before a boundary or in the boundary cycle is not seen by it and stays pending.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      recent_commit_q <= '0;
      active_enable_q <= '1;
      active_length_q <= {NumChannels{Len4096}};
      next_enable_q <= '1;
      next_length_q <= {NumChannels{Len4096}};
    end else begin
      recent_commit_q <= commit_i ? commit_mask_i : '0;

      for (int channel = 0; channel < NumChannels; channel++) begin
        if (cfg.boundary[channel]) begin
          active_enable_q[channel] <= next_enable_q[channel];
          active_length_q[channel] <= next_length_q[channel];
        end

        if (commit_i && commit_mask_i[channel]) begin
          pending_q[channel] <= 1'b1;
        end else if (cfg.boundary[channel] && !recent_commit_q[channel]) begin
          pending_q[channel] <= 1'b0;
        end

        if (pending_q[channel]) begin
          next_enable_q[channel] <= shadow_enable_i[channel];
          next_length_q[channel] <= shadow_length_i[channel];
        end else begin
          next_enable_q[channel] <= active_enable_q[channel];
          next_length_q[channel] <= active_length_q[channel];
        end
      end
    end
  end

  // bin maps, one stage behind the register like the pending copies, so that a write completing
  // in cycle c reaches boundaries whose slot start is in cycle c+1 or later and no earlier one
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_map_q <= {NumChannels{BinMapReset}};
    end else begin
      next_map_q <= bin_map_i;
    end
  end

  // global values, applied at the lowest channel's boundary
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      global_pending_q <= 1'b0;
      global_pending_seen_q <= 1'b0;
      global_recent_q <= 1'b0;
      global_channel_q <= '0;
      global_next_q <= reset_global();
      global_active_q <= reset_global();
    end else begin
      global_next_q <= shadow_global_i;
      global_pending_seen_q <= global_pending_q;
      global_recent_q <= commit_nonzero;

      if (global_pending_seen_q && cfg.boundary[global_channel_q]) begin
        global_active_q <= global_next_q;
      end

      if (commit_nonzero && !global_pending_q) begin
        global_pending_q <= 1'b1;
        global_channel_q <= lowest_channel;
      end else if (global_pending_seen_q && cfg.boundary[global_channel_q]
                   && !commit_nonzero && !global_recent_q) begin
        global_pending_q <= 1'b0;
      end
    end
  end

  assign pending_o = pending_q;
  assign global_pending_o = global_pending_q;
  assign active_global_o = global_active_q;

  assign cfg.next_enable = next_enable_q;
  assign cfg.next_length = next_length_q;
  assign cfg.next_map = next_map_q;
  assign cfg.rotation_enable = global_active_q.rotation_enable;
  assign cfg.tte_enable = global_active_q.tte_enable;
  assign cfg.scrub_enable = global_active_q.scrub_enable;
  assign cfg.march_program = global_active_q.march_program;
  assign cfg.march_last = global_active_q.march_last;
  assign cfg.march_backgrounds = global_active_q.march_backgrounds;
  assign cfg.tte_program = global_active_q.tte_program;
  assign cfg.tte_last = global_active_q.tte_last;
  assign cfg.tte_backgrounds = global_active_q.tte_backgrounds;
  assign cfg.scrub_interval = global_active_q.scrub_interval;
  assign cfg.gate_spares = global_active_q.gate_spares;
  assign cfg.gate_retired = global_active_q.gate_retired;
  assign cfg.pace = global_active_q.pace;
  assign cfg.power_timeout = global_active_q.power_timeout;
  assign cfg.wrap = global_active_q.wrap;
  assign cfg.wrap_grant_timeout = global_active_q.wrap_grant_timeout;

endmodule
