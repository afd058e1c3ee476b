// Per-port registers and counters

module cq_port_regs
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_write_param,
    input logic                    i_write_counter,
    input logic [REG_OFFSET_W-1:0] i_write_word,
    input logic [            31:0] i_write_mask,
    input logic [            31:0] i_write_bits,

    // A late quiet window only raises the interrupt, so it has no counter
    /* verilator lint_off UNUSEDSIGNAL */
    input cq_port_events_t i_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_replaced,
    input logic i_latency_valid,
    input logic [31:0] i_latency,
    input logic [FRAME_NUM_W-1:0] i_frame_number,
    input logic [SCALE_W-1:0] i_assured_scale,
    input logic i_quiet_applied,
    input logic i_quiet_late,

    input logic i_deferred_hit,
    input logic [COUNT_W-1:0] i_deferred_count,
    input logic i_list_hit,
    input logic [31:0] i_list_granted,
    input logic [31:0] i_list_capacity,
    input logic [31:0] i_list_dropped,
    input logic i_list_opens,
    input logic [PORT_FIGURE_W-1:0] i_list_used,
    input logic [PORT_FIGURE_W-1:0] i_list_idle,
    input logic [31:0] i_list_fc_dropped,
    input logic i_probes_hit,
    input logic [COUNT_W-1:0] i_list_probes,
    input logic i_wake_hit,
    input cq_fc_events_t i_fc_events,

    input logic i_commit_taken,
    input logic [NUM_PROFILES-1:0][UNIT_W-1:0] i_pending_gap,
    input logic [NUM_PROFILES-1:0][SHIFT_W-1:0] i_pending_shift,
    input logic [NUM_PROFILES-1:0] i_pending_fec,
    output logic [NUM_PROFILES-1:0][UNIT_W-1:0] o_shadow_gap,
    output logic [NUM_PROFILES-1:0][SHIFT_W-1:0] o_shadow_shift,
    output logic [NUM_PROFILES-1:0] o_shadow_fec,
    output logic o_profile_refused,

    output cq_port_cfg_t o_port_cfg,
    output cq_fc_cfg_t o_fc_cfg,
    output logic [UNIT_W-1:0] o_guar_cap,
    output cq_quiet_t o_quiet,

    output logic [REG_BLOCK_WORDS-1:0][31:0] o_param_view,
    output logic [REG_BLOCK_WORDS-1:0][31:0] o_counter_view,
    output logic [     UTIL_WORDS-1:0][31:0] o_util_view
);

  localparam int FRAME = frame_units(VARIANT);
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(rate_shift_max(VARIANT));
  localparam int NIBBLE_W = 4;

  // Reset values
  localparam logic [SETPOINT_W-1:0] SETPOINT_RESET = 16'h0080;
  localparam logic [31:0] GAINS_RESET = 32'h0400_0400;
  localparam logic [27:0] POLL_RESET = 28'h408_0000;
  localparam logic [25:0] GUARANTEE_RESET = {10'd32, UNIT_W'(FRAME)};
  localparam logic [UNIT_W-1:0] PROBE_SIZE_RESET = UNIT_W'(8);
  localparam logic [PROBE_LOG2_W-1:0] PROBE_LOG2_RESET = PROBE_LOG2_W'(3);
  localparam int HALF_COUNT_W = 16;

  // Sum of a 32-bit counter and a list figure
  // A 32-bit carry chain behind the list's hit is too long for the clock cycle, so each half is
  // added apart, the upper half for both carries in, and the lower half's carry picks one.
  function automatic logic [31:0] figure_sum(input logic [31:0] count, input logic [31:0] figure);
    logic [  HALF_COUNT_W:0] lower;
    logic [HALF_COUNT_W-1:0] upper_plain;
    // The low bit of the carried sum only brings the carry in
    // verilator lint_off UNUSEDSIGNAL
    logic [  HALF_COUNT_W:0] upper_carried;
    // verilator lint_on UNUSEDSIGNAL
    lower = {1'b0, count[HALF_COUNT_W-1:0]} + {1'b0, figure[HALF_COUNT_W-1:0]};
    upper_plain = count[31:HALF_COUNT_W] + figure[31:HALF_COUNT_W];
    upper_carried = {count[31:HALF_COUNT_W], 1'b1} + {figure[31:HALF_COUNT_W], 1'b1};
    return {
      lower[HALF_COUNT_W] ? upper_carried[HALF_COUNT_W:1] : upper_plain, lower[HALF_COUNT_W-1:0]
    };
  endfunction

  // Parameters
  logic enable_r;
  logic [1:0] cycle_log2_r;
  logic [SETPOINT_W-1:0] setpoint_r;
  logic [31:0] gains_r;
  logic [27:0] poll_r;
  logic [31:0] gaps01_r;
  logic [31:0] gaps23_r;
  logic [NUM_PROFILES-1:0][SHIFT_W-1:0] shadow_shift_r;
  logic [NUM_PROFILES-1:0] shadow_fec_r;
  logic [25:0] guarantee_r;
  logic [15:0] quiet_frame_r;
  logic [31:0] quiet_window_r;
  logic quiet_armed_r;
  logic quiet_applied_r;
  logic quiet_late_r;
  logic fc_enable_r;
  logic [FC_SLOT_LOG2_W-1:0] slot_log2_r;
  logic [UNIT_W-1:0] fc_overhead_r;
  logic [FRAME_NUM_W-1:0] slot_epoch_r;
  logic [UNIT_W-1:0] probe_size_r;
  logic [PROBE_LOG2_W-1:0] doze_log2_r;
  logic [PROBE_LOG2_W-1:0] sleep_log2_r;
  logic [UNIT_W-1:0] wake_threshold_r;

  // Counters
  logic [31:0] misses_r;
  logic [31:0] overruns_r;
  logic [31:0] fifo_overflows_r;
  logic [31:0] unmapped_r;
  logic [31:0] header_errors_r;
  logic [31:0] lost_bursts_r;
  logic [31:0] crc_errors_r;
  logic [31:0] deferred_bursts_r;
  logic [31:0] latency_last_r;
  logic [31:0] latency_max_r;
  logic [31:0] granted_units_r;
  logic [31:0] capacity_units_r;
  logic [31:0] guarantee_drops_r;
  logic latency_clear_r;
  logic latency_kept_r;
  logic [PORT_FIGURE_W-1:0] used_units_r;
  logic [PORT_FIGURE_W-1:0] idle_units_r;
  logic [31:0] fc_records_r;
  logic [31:0] fc_late_shares_r;
  logic [31:0] fc_refused_old_r;
  logic [31:0] fc_refused_horizon_r;
  logic [31:0] fc_refused_unbound_r;
  logic [31:0] fc_refused_disabled_r;
  logic [31:0] fc_dropped_units_r;
  logic [31:0] probes_r;
  logic [31:0] wakes_r;

  // Profile set in force since the last commit taken
  logic [NUM_PROFILES-1:0][UNIT_W-1:0] active_gap_r;
  logic [NUM_PROFILES-1:0][SHIFT_W-1:0] active_shift_r;
  logic [NUM_PROFILES-1:0] active_fec_r;

  logic [31:0] param_merged;
  logic arm;
  logic profiles_write;
  logic shift_too_high;
  logic profiles_taken;
  logic [1:0] miss_count;
  logic [31:0] misses_one;
  logic [31:0] misses_two;
  logic [31:0] latency_max_base;
  logic latency_clear;

  assign param_merged = (o_param_view[i_write_word] & ~i_write_mask) | i_write_bits;
  assign arm = i_write_param && (i_write_word == PARAM_QUIET_WINDOW);

  // Refuse a profile set with a rate shift the variant lacks
  always_comb begin
    shift_too_high = 1'b0;
    for (int k = 0; k < NUM_PROFILES; k++) begin
      if (param_merged[k*NIBBLE_W+:SHIFT_W] > SHIFT_MAX) begin
        shift_too_high = 1'b1;
      end
    end
  end

  assign profiles_write = i_write_param && (i_write_word == PARAM_PROFILES);
  assign profiles_taken = profiles_write & ~shift_too_high;
  assign o_profile_refused = profiles_write & shift_too_high;

  // Write the parameters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      cycle_log2_r <= '0;
      setpoint_r <= SETPOINT_RESET;
      gains_r <= GAINS_RESET;
      poll_r <= POLL_RESET;
      gaps01_r <= '0;
      gaps23_r <= '0;
      shadow_shift_r <= '0;
      shadow_fec_r <= '0;
      guarantee_r <= GUARANTEE_RESET;
      quiet_frame_r <= '0;
      quiet_window_r <= '0;
      fc_enable_r <= 1'b0;
      slot_log2_r <= '0;
      fc_overhead_r <= '0;
      slot_epoch_r <= '0;
      probe_size_r <= PROBE_SIZE_RESET;
      doze_log2_r <= PROBE_LOG2_RESET;
      sleep_log2_r <= PROBE_LOG2_RESET;
      wake_threshold_r <= '0;
    end else if (i_write_param) begin
      case (i_write_word)
        PARAM_PORT_CTRL: begin
          enable_r <= param_merged[0];
          cycle_log2_r <= param_merged[5:4];
        end
        PARAM_SETPOINTS: setpoint_r <= param_merged[SETPOINT_W-1:0];
        PARAM_GAINS: gains_r <= param_merged;
        PARAM_POLL: poll_r <= param_merged[27:0];
        PARAM_GAPS01: gaps01_r <= param_merged;
        PARAM_GAPS23: gaps23_r <= param_merged;
        PARAM_GUARANTEE: guarantee_r <= param_merged[25:0];
        PARAM_QUIET_FRAME: quiet_frame_r <= param_merged[15:0];
        PARAM_QUIET_WINDOW: quiet_window_r <= param_merged;
        PARAM_FORECAST: begin
          fc_enable_r   <= param_merged[0];
          slot_log2_r   <= param_merged[5:4];
          fc_overhead_r <= param_merged[31:16];
        end
        PARAM_SLOT_EPOCH: slot_epoch_r <= param_merged[15:0];
        PARAM_POWER: begin
          probe_size_r <= (param_merged[15:0] == '0) ? UNIT_W'(1) : param_merged[15:0];
          doze_log2_r  <= param_merged[18:16];
          sleep_log2_r <= param_merged[22:20];
        end
        PARAM_WAKE: wake_threshold_r <= param_merged[15:0];
        PARAM_PROFILES: begin
          if (profiles_taken) begin
            for (int k = 0; k < NUM_PROFILES; k++) begin
              shadow_shift_r[k] <= param_merged[k*NIBBLE_W+:SHIFT_W];
              shadow_fec_r[k]   <= param_merged[k*NIBBLE_W+SHIFT_W];
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Take the pending profile set with the commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_gap_r   <= '0;
      active_shift_r <= '0;
      active_fec_r   <= '0;
    end else if (i_commit_taken) begin
      active_gap_r   <= i_pending_gap;
      active_shift_r <= i_pending_shift;
      active_fec_r   <= i_pending_fec;
    end
  end

  // Arm the quiet window, an arming write wins over the sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_armed_r <= 1'b0;
      quiet_applied_r <= 1'b0;
      quiet_late_r <= 1'b0;
    end else if (arm) begin
      quiet_armed_r <= 1'b1;
      quiet_applied_r <= 1'b0;
      quiet_late_r <= 1'b0;
    end else if (i_quiet_applied) begin
      quiet_armed_r   <= 1'b0;
      quiet_applied_r <= 1'b1;
    end else if (i_quiet_late) begin
      quiet_armed_r <= 1'b0;
      quiet_late_r  <= 1'b1;
    end
  end

  // Count events
  assign miss_count = {1'b0, i_events.miss} + {1'b0, i_replaced};

  // Add to the miss count ahead of the events, which only pick one of the sums
  assign misses_one = misses_r + 32'd1;
  assign misses_two = misses_r + 32'd2;

  // Clear LATENCY_MAX one clock cycle after the write, keeping a latency that came with it
  assign latency_clear = i_write_counter && (i_write_word == COUNTER_LATENCY_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_clear_r <= 1'b0;
      latency_kept_r  <= 1'b0;
    end else begin
      latency_clear_r <= latency_clear;
      latency_kept_r  <= i_latency_valid;
    end
  end

  always_comb begin
    latency_max_base = latency_max_r;
    if (latency_clear_r) begin
      latency_max_base = latency_kept_r ? latency_last_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      misses_r <= '0;
      overruns_r <= '0;
      fifo_overflows_r <= '0;
      unmapped_r <= '0;
      header_errors_r <= '0;
      lost_bursts_r <= '0;
      crc_errors_r <= '0;
      deferred_bursts_r <= '0;
      latency_last_r <= '0;
      latency_max_r <= '0;
      granted_units_r <= '0;
      capacity_units_r <= '0;
      guarantee_drops_r <= '0;
    end else begin
      if (miss_count == 2'd2) begin
        misses_r <= misses_two;
      end else if (miss_count == 2'd1) begin
        misses_r <= misses_one;
      end
      if (i_events.overrun) begin
        overruns_r <= overruns_r + 1'b1;
      end
      fifo_overflows_r <= fifo_overflows_r + 32'(i_events.fifo_overflow);
      unmapped_r <= unmapped_r + 32'(i_events.unmapped) + 32'(i_events.report_unmapped);
      header_errors_r <= header_errors_r + 32'(i_events.header_error);
      lost_bursts_r <= lost_bursts_r + 32'(i_events.lost_burst);
      crc_errors_r <= crc_errors_r + 32'(i_events.crc_error);
      if (i_deferred_hit) begin
        deferred_bursts_r <= deferred_bursts_r + 32'(i_deferred_count);
      end
      latency_max_r <= latency_max_base;
      if (i_latency_valid) begin
        latency_last_r <= i_latency;
        if (i_latency > latency_max_base) begin
          latency_max_r <= i_latency;
        end
      end
      if (i_list_hit) begin
        granted_units_r   <= i_list_granted;
        capacity_units_r  <= i_list_capacity;
        guarantee_drops_r <= figure_sum(guarantee_drops_r, i_list_dropped);
      end
    end
  end

  // Keep the sums of the last computation that opened a DBA cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_units_r <= '0;
      idle_units_r <= '0;
    end else if (i_list_hit && i_list_opens) begin
      used_units_r <= i_list_used;
      idle_units_r <= i_list_idle;
    end
  end

  // Count forecast records, refusals, late shares and dropped units
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_records_r <= '0;
      fc_late_shares_r <= '0;
      fc_refused_old_r <= '0;
      fc_refused_horizon_r <= '0;
      fc_refused_unbound_r <= '0;
      fc_refused_disabled_r <= '0;
      fc_dropped_units_r <= '0;
    end else begin
      fc_records_r <= fc_records_r + 32'(i_fc_events.record);
      fc_late_shares_r <= fc_late_shares_r + 32'(i_fc_events.late_share);
      fc_refused_old_r <= fc_refused_old_r + 32'(i_fc_events.refused_old);
      fc_refused_horizon_r <= fc_refused_horizon_r + 32'(i_fc_events.refused_horizon);
      fc_refused_unbound_r <= fc_refused_unbound_r + 32'(i_fc_events.refused_unbound);
      fc_refused_disabled_r <= fc_refused_disabled_r + 32'(i_fc_events.refused_disabled);
      if (i_list_hit) begin
        fc_dropped_units_r <= figure_sum(fc_dropped_units_r, i_list_fc_dropped);
      end
    end
  end

  // Count probes of lists in time and wakes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probes_r <= '0;
      wakes_r  <= '0;
    end else begin
      if (i_probes_hit) begin
        probes_r <= figure_sum(probes_r, 32'(i_list_probes));
      end
      wakes_r <= wakes_r + 32'(i_wake_hit);
    end
  end

  // Build the read views
  always_comb begin
    o_param_view = '0;
    o_param_view[PARAM_PORT_CTRL] = {26'd0, cycle_log2_r, 3'd0, enable_r};
    o_param_view[PARAM_SETPOINTS] = 32'(setpoint_r);
    o_param_view[PARAM_GAINS] = gains_r;
    o_param_view[PARAM_POLL] = {4'd0, poll_r};
    o_param_view[PARAM_GAPS01] = gaps01_r;
    o_param_view[PARAM_GAPS23] = gaps23_r;
    o_param_view[PARAM_GUARANTEE] = {6'd0, guarantee_r};
    o_param_view[PARAM_QUIET_FRAME] = {16'd0, quiet_frame_r};
    o_param_view[PARAM_QUIET_WINDOW] = quiet_window_r;
    o_param_view[PARAM_QUIET_STATUS] = {29'd0, quiet_late_r, quiet_applied_r, quiet_armed_r};
    o_param_view[PARAM_FORECAST] = {fc_overhead_r, 10'd0, slot_log2_r, 3'd0, fc_enable_r};
    o_param_view[PARAM_SLOT_EPOCH] = {16'd0, slot_epoch_r};
    o_param_view[PARAM_POWER] = {9'd0, sleep_log2_r, 1'b0, doze_log2_r, probe_size_r};
    o_param_view[PARAM_WAKE] = {16'd0, wake_threshold_r};
    for (int k = 0; k < NUM_PROFILES; k++) begin
      o_param_view[PARAM_PROFILES][k*NIBBLE_W+:NIBBLE_W] = {
        1'b0, shadow_fec_r[k], shadow_shift_r[k]
      };
    end
  end

  always_comb begin
    o_counter_view = '0;
    o_counter_view[0] = misses_r;
    o_counter_view[1] = overruns_r;
    o_counter_view[2] = fifo_overflows_r;
    o_counter_view[3] = unmapped_r;
    o_counter_view[4] = header_errors_r;
    o_counter_view[5] = lost_bursts_r;
    o_counter_view[6] = crc_errors_r;
    o_counter_view[7] = deferred_bursts_r;
    o_counter_view[8] = latency_last_r;
    o_counter_view[9] = latency_max_r;
    o_counter_view[10] = granted_units_r;
    o_counter_view[11] = capacity_units_r;
    o_counter_view[12] = 32'(i_assured_scale);
    o_counter_view[13] = 32'(i_frame_number);
    o_counter_view[14] = guarantee_drops_r;
  end

  always_comb begin
    o_util_view = '0;
    o_util_view[UTIL_USED_UNITS] = 32'(used_units_r);
    o_util_view[UTIL_IDLE_UNITS] = 32'(idle_units_r);
    o_util_view[UTIL_FC_RECORDS] = fc_records_r;
    o_util_view[UTIL_FC_LATE_SHARES] = fc_late_shares_r;
    o_util_view[UTIL_FC_REFUSED_OLD] = fc_refused_old_r;
    o_util_view[UTIL_FC_REFUSED_HORIZON] = fc_refused_horizon_r;
    o_util_view[UTIL_FC_REFUSED_UNBOUND] = fc_refused_unbound_r;
    o_util_view[UTIL_FC_REFUSED_DISABLED] = fc_refused_disabled_r;
    o_util_view[UTIL_FC_DROPPED_UNITS] = fc_dropped_units_r;
    o_util_view[UTIL_PROBES] = probes_r;
    o_util_view[UTIL_WAKES] = wakes_r;
  end

  // Drive the parameters
  always_comb begin
    o_port_cfg = '0;
    o_port_cfg.enable = enable_r;
    o_port_cfg.cycle_log2 = cycle_log2_r;
    o_port_cfg.idle_setpoint = setpoint_r;
    o_port_cfg.kp = gains_r[15:0];
    o_port_cfg.ki = gains_r[31:16];
    o_port_cfg.poll_size = poll_r[15:0];
    o_port_cfg.poll_interval = poll_r[23:16];
    o_port_cfg.stale_limit = poll_r[27:24];
    o_port_cfg.gap = active_gap_r;
    o_port_cfg.shift = active_shift_r;
    o_port_cfg.fec = active_fec_r;
    o_port_cfg.surplus_reserve = guarantee_r[25:16];
    o_port_cfg.probe_size = probe_size_r;
    o_port_cfg.doze_log2 = doze_log2_r;
    o_port_cfg.sleep_log2 = sleep_log2_r;
    o_port_cfg.wake_threshold = wake_threshold_r;
  end

  // Forecast parameters bypass the snapshot, the port enable included
  assign o_fc_cfg = '{
          enable: enable_r & fc_enable_r,
          slot_log2: slot_log2_r,
          epoch: slot_epoch_r,
          overhead: fc_overhead_r
      };

  // Shadow profile set for the commit check
  assign o_shadow_gap = {gaps23_r, gaps01_r};
  assign o_shadow_shift = shadow_shift_r;
  assign o_shadow_fec = shadow_fec_r;

  assign o_guar_cap = guarantee_r[15:0];
  assign o_quiet = '{
          armed: quiet_armed_r,
          frame: quiet_frame_r,
          start: quiet_window_r[15:0],
          length: quiet_window_r[31:16]
      };

`ifndef SYNTHESIS
  // A write goes to one block at most
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_write_param, i_write_counter}
  ) && !(i_write_param && i_write_counter));

  // An armed window has neither outcome set
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet_armed_r |-> !quiet_applied_r && !quiet_late_r);

  // Shadow and active profile sets hold only the variant's rate shifts
  for (genvar k = 0; k < NUM_PROFILES; k++) begin : g_shift_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_shift_r[k] <= SHIFT_MAX);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) active_shift_r[k] <= SHIFT_MAX);
  end

  // A refused profile write leaves the shadow set as it was
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_profile_refused |=> $stable(
      shadow_shift_r
  ) && $stable(
      shadow_fec_r
  ));

  // The active set changes only with a commit taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit_taken |=> $stable(
      active_gap_r
  ) && $stable(
      active_shift_r
  ) && $stable(
      active_fec_r
  ));

  // The probe size is never 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n) probe_size_r != '0);

  // A cleared LATENCY_MAX with no latency to keep reads zero
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      latency_clear_r && !latency_kept_r && !i_latency_valid |=> latency_max_r == '0);
`endif

endmodule
