// Cover points of the top-level test plan

// Top-level cover points, on the ports and the nets between units
module cq_top_cover
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_axi_awvalid,
    input logic       i_axi_bvalid,
    input logic       i_axi_bready,
    input logic [1:0] i_axi_bresp,
    input logic       i_axi_rvalid,
    input logic       i_axi_rready,
    input logic [1:0] i_axi_rresp,
    input logic       i_irq,

    input logic [NUM_PORTS-1:0] i_frame_sync,
    input logic [NUM_PORTS-1:0] i_desc_valid,
    input logic [NUM_PORTS-1:0] i_desc_idle,
    input logic [NUM_PORTS-1:0] i_dbru_valid,

    input logic [NUM_PORTS-1:0]             i_list_valid,
    input logic [NUM_PORTS-1:0][BEAT_W-1:0] i_list_data,
    input logic [NUM_PORTS-1:0]             i_list_last,
    input logic [NUM_PORTS-1:0]             i_list_ready,

    input cq_port_events_t [NUM_PORTS-1:0] i_events,
    input cq_port_cfg_t    [NUM_PORTS-1:0] i_port_cfg,
    input cq_quiet_t       [NUM_PORTS-1:0] i_quiet,
    input logic            [NUM_PORTS-1:0] i_quiet_applied,
    input logic            [NUM_PORTS-1:0] i_quiet_late,
    input logic            [NUM_PORTS-1:0] i_replaced,
    input logic            [NUM_PORTS-1:0] i_latency_valid,
    input logic            [NUM_PORTS-1:0] i_obs_sync,
    input logic            [NUM_PORTS-1:0] i_obs_opens_cycle,

    input logic                 i_commit_valid,
    input logic [NUM_PORTS-1:0] i_commit_armed,
    input logic [NUM_PORTS-1:0] i_commit_taken,
    input logic [NUM_PORTS-1:0] i_commit_refused,
    input logic [NUM_PORTS-1:0] i_commit_scaled,

    input logic        [1:0]                   i_slot_req,
    input cq_slot_op_e [1:0]                   i_slot_op,
    input logic        [1:0][TABLE_DATA_W-1:0] i_slot_wdata,
    input logic        [NUM_PORTS-1:0]         i_map_req,
    input cq_map_op_e                          i_map_op,

    input logic [1:0]              i_req_pop,
    input logic [1:0]              i_list_done,
    input logic [1:0][COUNT_W-1:0] i_list_count,
    input logic [1:0][COUNT_W-1:0] i_list_deferred,
    input logic [1:0][       31:0] i_list_dropped
);

  localparam int FRAME = frame_units(VARIANT);
  localparam bit FULL_BUILD = NUM_PORTS * TCONTS_PER_PORT == 8192;

  logic rst_r;
  logic first_cycle;
  logic [1:0] computing_r;
  logic [NUM_PORTS-1:0] ports_listed_r;
  logic [NUM_PORTS-1:0] header_next_r;
  logic [NUM_PORTS-1:0][ALLOC_ID_W-1:0] last_alloc_id_r;
  logic [NUM_PORTS-1:0] record_seen_r;
  logic [2:0][NUM_PORTS-1:0] desc_history_r;
  logic [2:0][NUM_PORTS-1:0] dbru_history_r;
  logic [NUM_PORTS-1:0] boundary;
  logic boundary_r;
  logic deleted_r;
  logic [NUM_PORTS-1:0] armed_r;
  logic arming;
  logic arming_r;
  logic [NUM_PORTS-1:0] beat;
  cq_record_t [NUM_PORTS-1:0] record;
  cq_sla_t [1:0] slot_sla;
  logic [NUM_PORTS-1:0] event_miss;
  logic [NUM_PORTS-1:0] event_overrun;
  logic [NUM_PORTS-1:0] event_unmapped;
  logic [NUM_PORTS-1:0] event_report_unmapped;
  logic [NUM_PORTS-1:0] event_header_error;
  logic [NUM_PORTS-1:0] event_lost_burst;
  logic [NUM_PORTS-1:0] event_crc_error;
  logic [NUM_PORTS-1:0][SHIFT_W-1:0] record_shift;
  logic [NUM_PORTS-1:0] record_fec;
  logic [NUM_PORTS-1:0] profiles_changed;
  cq_port_cfg_t [NUM_PORTS-1:0] port_cfg_r;

  // Track reset release, computations and list streams
  assign first_cycle = i_rst_n && !rst_r;
  assign arming = |(i_commit_armed & ~armed_r);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      beat[p] = i_list_valid[p] && i_list_ready[p];
      record[p] = cq_record_t'(i_list_data[p]);
      boundary[p] = i_obs_sync[p] && i_obs_opens_cycle[p];
      event_miss[p] = i_events[p].miss;
      event_overrun[p] = i_events[p].overrun;
      event_unmapped[p] = i_events[p].unmapped;
      event_report_unmapped[p] = i_events[p].report_unmapped;
      event_header_error[p] = i_events[p].header_error;
      event_lost_burst[p] = i_events[p].lost_burst;
      event_crc_error[p] = i_events[p].crc_error;
      record_shift[p] = i_port_cfg[p].shift[record[p].profile];
      record_fec[p] = i_port_cfg[p].fec[record[p].profile];
      profiles_changed[p] = i_port_cfg[p].gap != port_cfg_r[p].gap
          || i_port_cfg[p].shift != port_cfg_r[p].shift || i_port_cfg[p].fec != port_cfg_r[p].fec;
    end
    for (int e = 0; e < 2; e++) begin
      slot_sla[e] = cq_sla_t'(i_slot_wdata[e][SLA_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    rst_r <= i_rst_n;
    port_cfg_r <= i_port_cfg;
    if (!i_rst_n) begin
      computing_r <= '0;
      ports_listed_r <= '0;
      header_next_r <= '1;
      record_seen_r <= '0;
      last_alloc_id_r <= '0;
      desc_history_r <= '0;
      dbru_history_r <= '0;
      boundary_r <= 1'b0;
      deleted_r <= 1'b0;
      armed_r <= '0;
      arming_r <= 1'b0;
    end else begin
      computing_r <= (computing_r | i_req_pop) & ~i_list_done;
      desc_history_r <= {desc_history_r[1:0], i_desc_valid};
      dbru_history_r <= {dbru_history_r[1:0], i_dbru_valid};
      boundary_r <= |boundary;
      armed_r <= i_commit_armed;
      arming_r <= arming;
      if (|i_map_req && i_map_op == MAP_DELETE) deleted_r <= 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (beat[p]) begin
          header_next_r[p] <= i_list_last[p];
          record_seen_r[p] <= !header_next_r[p] && !i_list_last[p];
          last_alloc_id_r[p] <= record[p].alloc_id;
          if (i_list_last[p]) ports_listed_r[p] <= 1'b1;
        end
      end
    end
  end

  // Register access and reset
  c_slverr_read :
  cover property (@(posedge i_clk) i_rst_n && i_axi_rvalid && i_axi_rready && i_axi_rresp == 2'b10);
  c_slverr_write :
  cover property (@(posedge i_clk) i_rst_n && i_axi_bvalid && i_axi_bready && i_axi_bresp == 2'b10);
  c_write_first_cycle : cover property (@(posedge i_clk) first_cycle && i_axi_awvalid);
  c_desc_first_cycle : cover property (@(posedge i_clk) first_cycle && |i_desc_valid);
  c_report_first_cycle : cover property (@(posedge i_clk) first_cycle && |i_dbru_valid);
  c_reset_mid_traffic :
  cover property (@(posedge i_clk) rst_r && !i_rst_n && (|i_list_valid || |i_desc_valid));
  c_reset_in_computation : cover property (@(posedge i_clk) rst_r && !i_rst_n && |computing_r);
  c_irq : cover property (@(posedge i_clk) i_rst_n && i_irq);

  // Lists on every port, records, splits and flags
  c_list_every_port : cover property (@(posedge i_clk) i_rst_n && &ports_listed_r);
  c_records_full :
  cover property (@(posedge i_clk) i_rst_n && |(i_list_done &
      {i_list_count[1] == COUNT_W'(RECORDS_PER_FRAME), i_list_count[0] == COUNT_W'(RECORDS_PER_FRAME)}));
  c_split_grant :
  cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & record_seen_r &
      split_match(record, last_alloc_id_r)));
  c_poll_grant :
  cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & dbru_flags(record)));
  c_ploam_record :
  cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & ploam_flags(record)));
  c_rate_shift_0 :
  cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & shift_is(record_shift, 0)));
  c_rate_shift_1 :
  cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & shift_is(record_shift, 1)));
  c_rate_shift_2 :
  cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & shift_is(record_shift, 2)));
  c_fec_record : cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & record_fec));
  c_plain_record : cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & ~record_fec));
  c_profile_commit : cover property (@(posedge i_clk) i_rst_n && rst_r && |profiles_changed);
  c_record_at_frame_end :
  cover property (@(posedge i_clk) i_rst_n && |(beat & ~header_next_r & ends_at_frame_end(record)));
  c_deferred :
  cover property (@(posedge i_clk) i_rst_n && |(i_list_done &
      {i_list_deferred[1] != '0, i_list_deferred[0] != '0}));
  c_guarantee_drop :
  cover property (@(posedge i_clk) i_rst_n && |(i_list_done &
      {i_list_dropped[1] != '0, i_list_dropped[0] != '0}));
  c_fixed_interval_8 :
  cover property (@(posedge i_clk) i_rst_n && |(i_slot_req &
      {i_slot_op[1] == SLOT_SLA_WRITE && slot_sla[1].fixed_interval == 3'd7 &&
       slot_sla[1].fixed_size != '0,
       i_slot_op[0] == SLOT_SLA_WRITE && slot_sla[0].fixed_interval == 3'd7 &&
       slot_sla[0].fixed_size != '0}));

  // Frame sequencing and list buffers
  c_all_syncs_aligned_full : cover property (@(posedge i_clk) i_rst_n && FULL_BUILD && &i_frame_sync);
  c_latency : cover property (@(posedge i_clk) i_rst_n && |i_latency_valid);
  c_replaced : cover property (@(posedge i_clk) i_rst_n && |i_replaced);
  c_overrun : cover property (@(posedge i_clk) i_rst_n && |event_overrun);
  c_miss : cover property (@(posedge i_clk) i_rst_n && |event_miss);
  c_quiet_applied : cover property (@(posedge i_clk) i_rst_n && |i_quiet_applied);
  c_quiet_late : cover property (@(posedge i_clk) i_rst_n && |i_quiet_late);
  c_quiet_across_frame_end :
  cover property (@(posedge i_clk) i_rst_n && |(i_quiet_applied & quiet_past_end(i_quiet)));

  // Commit timing and results
  c_commit_at_boundary : cover property (@(posedge i_clk) i_rst_n && i_commit_valid && |boundary);
  c_boundary_before_arming : cover property (@(posedge i_clk) i_rst_n && arming && boundary_r);
  c_boundary_with_arming :
  cover property (@(posedge i_clk) i_rst_n && |boundary && (arming || arming_r));
  c_commit_taken : cover property (@(posedge i_clk) i_rst_n && |i_commit_taken);
  c_commit_refused : cover property (@(posedge i_clk) i_rst_n && |i_commit_refused);
  c_assured_scaled : cover property (@(posedge i_clk) i_rst_n && |i_commit_scaled);

  // Table commands racing a computation
  c_map_delete_in_computation :
  cover property (@(posedge i_clk) i_rst_n && |i_map_req && i_map_op == MAP_DELETE && |computing_r);
  c_map_insert_after_delete :
  cover property (@(posedge i_clk) i_rst_n && |i_map_req && i_map_op == MAP_INSERT && deleted_r);
  c_stats_in_computation :
  cover property (@(posedge i_clk) i_rst_n && |(i_slot_req & computing_r &
      {i_slot_op[1] inside {SLOT_STATS_READ, SLOT_STATS_TAKE},
       i_slot_op[0] inside {SLOT_STATS_READ, SLOT_STATS_TAKE}}));

  // Descriptors and reports
  c_lost_burst : cover property (@(posedge i_clk) i_rst_n && |event_lost_burst);
  c_lost_two_frame_cycle :
  cover property (@(posedge i_clk) i_rst_n && |(event_lost_burst & two_frame_cycle(i_port_cfg)));
  c_header_error : cover property (@(posedge i_clk) i_rst_n && |event_header_error);
  c_desc_unmapped : cover property (@(posedge i_clk) i_rst_n && |event_unmapped);
  c_desc_idle : cover property (@(posedge i_clk) i_rst_n && |(i_desc_valid & i_desc_idle));
  c_desc_peak_rate : cover property (@(posedge i_clk) i_rst_n && |(i_desc_valid & desc_history_r[2]));
  c_report_peak_rate : cover property (@(posedge i_clk) i_rst_n && |(i_dbru_valid & dbru_history_r[2]));
  c_report_with_desc : cover property (@(posedge i_clk) i_rst_n && |(i_dbru_valid & i_desc_valid));
  c_report_at_sync : cover property (@(posedge i_clk) i_rst_n && |(i_dbru_valid & i_frame_sync));
  c_report_crc_error : cover property (@(posedge i_clk) i_rst_n && |event_crc_error);
  c_report_unmapped : cover property (@(posedge i_clk) i_rst_n && |event_report_unmapped);

  function automatic logic [NUM_PORTS-1:0] split_match(input cq_record_t [NUM_PORTS-1:0] records,
                                                       input logic [NUM_PORTS-1:0][ALLOC_ID_W-1:0] ids);
    logic [NUM_PORTS-1:0] bits;
    for (int p = 0; p < NUM_PORTS; p++) bits[p] = records[p].alloc_id == ids[p];
    return bits;
  endfunction

  function automatic logic [NUM_PORTS-1:0] dbru_flags(input cq_record_t [NUM_PORTS-1:0] records);
    logic [NUM_PORTS-1:0] bits;
    for (int p = 0; p < NUM_PORTS; p++) bits[p] = records[p].dbru;
    return bits;
  endfunction

  function automatic logic [NUM_PORTS-1:0] ploam_flags(input cq_record_t [NUM_PORTS-1:0] records);
    logic [NUM_PORTS-1:0] bits;
    for (int p = 0; p < NUM_PORTS; p++) bits[p] = records[p].ploam;
    return bits;
  endfunction

  function automatic logic [NUM_PORTS-1:0] shift_is(
      input logic [NUM_PORTS-1:0][SHIFT_W-1:0] shifts, input int value);
    logic [NUM_PORTS-1:0] bits;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bits[p] = shifts[p] == SHIFT_W'(value);
    end
    return bits;
  endfunction

  function automatic logic [NUM_PORTS-1:0] ends_at_frame_end(input cq_record_t [NUM_PORTS-1:0] records);
    logic [NUM_PORTS-1:0] bits;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bits[p] = ({1'b0, records[p].start} + {1'b0, records[p].size}) == (UNIT_W + 1)'(FRAME);
    end
    return bits;
  endfunction

  function automatic logic [NUM_PORTS-1:0] quiet_past_end(input cq_quiet_t [NUM_PORTS-1:0] windows);
    logic [NUM_PORTS-1:0] bits;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bits[p] = windows[p].length != '0 &&
          ({1'b0, windows[p].start} + {1'b0, windows[p].length}) > (UNIT_W + 1)'(FRAME);
    end
    return bits;
  endfunction

  function automatic logic [NUM_PORTS-1:0] two_frame_cycle(input cq_port_cfg_t [NUM_PORTS-1:0] cfg);
    logic [NUM_PORTS-1:0] bits;
    for (int p = 0; p < NUM_PORTS; p++) bits[p] = cfg[p].cycle_log2 == 2'd1;
    return bits;
  endfunction

endmodule

// Table command results, on the ports of the table access engine
module cq_table_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_init_done,
    input logic       i_cmd_valid,
    input logic [2:0] i_cmd_table,
    input logic [1:0] i_cmd_op,
    input logic       i_busy,
    input logic [3:0] i_result
);

  logic busy_r;
  logic [2:0] table_r;
  logic [1:0] op_r;
  logic finished;

  // Hold the command until its result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      table_r <= '0;
      op_r <= '0;
    end else begin
      busy_r <= i_busy;
      if (i_cmd_valid) begin
        table_r <= i_cmd_table;
        op_r <= i_cmd_op;
      end
    end
  end

  assign finished = i_rst_n && busy_r && !i_busy;

  c_table_done : cover property (@(posedge i_clk) finished && i_result == 4'd0);
  c_shadow_write_busy :
  cover property (@(posedge i_clk) finished && i_init_done && table_r == 3'd0 && op_r == 2'd1 &&
      i_result == 4'd1);
  c_map_full : cover property (@(posedge i_clk) finished && table_r == 3'd3 && i_result == 4'd2);
  c_deactivate :
  cover property (@(posedge i_clk) finished && table_r == 3'd5 && op_r == 2'd1 && i_result == 4'd0);
  c_stats_read :
  cover property (@(posedge i_clk) finished && table_r == 3'd6 && op_r == 2'd0 && i_result == 4'd0);
  c_stats_read_clear :
  cover property (@(posedge i_clk) finished && table_r == 3'd6 && op_r == 2'd1 && i_result == 4'd0);

endmodule

// Saturation of the observation entries, on the ports of the store
module cq_obs_cover
  import cq_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [OBS_W-1:0]       i_rd_data_units,
    input logic [OBS_W-1:0]       i_rd_idle_units,
    input logic [FRAME_CNT_W-1:0] i_closed_count
);

  c_obs_entry_saturated :
  cover property (@(posedge i_clk) i_rst_n && (&i_rd_data_units || &i_rd_idle_units));
  c_obs_count_saturated : cover property (@(posedge i_clk) i_rst_n && &i_closed_count);

endmodule

// Forecast stream cover points, on the top-level ports
module cq_fc_stream_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fc_valid,
    input logic i_fc_ready
);

  logic rst_r;

  always_ff @(posedge i_clk) begin
    rst_r <= i_rst_n;
  end

  c_fc_offered_first_cycle : cover property (@(posedge i_clk) i_rst_n && !rst_r && i_fc_valid);
  c_fc_offered_in_reset : cover property (@(posedge i_clk) !i_rst_n && i_fc_valid && !i_fc_ready);

endmodule

// Forecast cover points, on the ports of the forecast unit
module cq_fc_cover
  import cq_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input logic                    i_fc_valid,
    input logic                    i_fc_ready,
    input logic [      PORT_W-1:0] i_fc_port,
    input logic [   FC_SLOT_W-1:0] i_fc_slot,
    input logic [  FC_BYTES_W-1:0] i_fc_bytes,

    input cq_fc_cfg_t    [NUM_PORTS-1:0]                  i_cfg,
    input logic          [NUM_PORTS-1:0]                  i_sync,
    input logic          [NUM_PORTS-1:0][FRAME_NUM_W-1:0] i_frame_number,
    input logic          [          1:0]                  i_rd_hit,
    input logic          [          1:0]                  i_pass_end,
    input cq_fc_events_t [NUM_PORTS-1:0]                  i_events
);

  logic rst_r;
  logic taken;
  logic taken_r;
  logic [NUM_PORTS-1:0] taken_port;
  logic [NUM_PORTS-1:0] late;
  logic [NUM_PORTS-1:0] old;
  logic [NUM_PORTS-1:0] horizon;
  logic [NUM_PORTS-1:0] unbound;
  logic [NUM_PORTS-1:0] disabled;
  logic [NUM_PORTS-1:0] wrap;
  logic [NUM_PORTS-1:0][3:0] slot_length;

  // Record handshakes and events per port
  assign taken = i_fc_valid && i_fc_ready;
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      taken_port[port] = taken && i_fc_port == PORT_W'(port);
      late[port] = i_events[port].late_share;
      old[port] = i_events[port].refused_old;
      horizon[port] = i_events[port].refused_horizon;
      unbound[port] = i_events[port].refused_unbound;
      disabled[port] = i_events[port].refused_disabled;
      wrap[port] = i_sync[port] && i_cfg[port].enable && &i_frame_number[port];
      for (int length = 0; length < 4; length++) begin
        slot_length[port][length] = taken_port[port] && i_cfg[port].enable
            && i_cfg[port].slot_log2 == FC_SLOT_LOG2_W'(length);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rst_r <= i_rst_n;
    taken_r <= taken && i_rst_n;
  end

  c_fc_record : cover property (@(posedge i_clk) i_rst_n && taken);
  c_fc_back_to_back : cover property (@(posedge i_clk) i_rst_n && taken && taken_r);
  c_fc_held : cover property (@(posedge i_clk) i_rst_n && i_init_done && i_fc_valid && !i_fc_ready);
  c_fc_bytes_max : cover property (@(posedge i_clk) i_rst_n && taken && &i_fc_bytes);
  c_fc_slot_last : cover property (@(posedge i_clk) i_rst_n && taken && &i_fc_slot);
  c_fc_slot_first : cover property (@(posedge i_clk) i_rst_n && taken && i_fc_slot == '0);
  c_fc_port_outside : cover property (@(posedge i_clk)
      i_rst_n && taken && 32'(i_fc_port) >= NUM_PORTS);
  c_fc_record_at_sync : cover property (@(posedge i_clk) i_rst_n && |(taken_port & i_sync));
  c_fc_record_at_pass_end : cover property (@(posedge i_clk) i_rst_n && taken && |i_pass_end);
  c_fc_slot_1 : cover property (@(posedge i_clk) i_rst_n && |slot_length[0]);
  c_fc_slot_2 : cover property (@(posedge i_clk) i_rst_n && |slot_length[1]);
  c_fc_slot_4 : cover property (@(posedge i_clk) i_rst_n && |slot_length[2]);
  c_fc_slot_8 : cover property (@(posedge i_clk) i_rst_n && |slot_length[3]);
  c_fc_frame_wrap : cover property (@(posedge i_clk) i_rst_n && |wrap);
  c_fc_hit : cover property (@(posedge i_clk) i_rst_n && |i_rd_hit);
  c_fc_late_share : cover property (@(posedge i_clk) i_rst_n && |late);
  c_fc_refused_old : cover property (@(posedge i_clk) i_rst_n && |old);
  c_fc_refused_horizon : cover property (@(posedge i_clk) i_rst_n && |horizon);
  c_fc_refused_unbound : cover property (@(posedge i_clk) i_rst_n && |unbound);
  c_fc_refused_disabled : cover property (@(posedge i_clk) i_rst_n && |disabled);

endmodule

bind cq_dba_top cq_top_cover #(
    .VARIANT        (VARIANT),
    .NUM_PORTS      (NUM_PORTS),
    .TCONTS_PER_PORT(TCONTS_PER_PORT)
) u_top_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_axi_awvalid    (i_axi_awvalid),
    .i_axi_bvalid     (o_axi_bvalid),
    .i_axi_bready     (i_axi_bready),
    .i_axi_bresp      (o_axi_bresp),
    .i_axi_rvalid     (o_axi_rvalid),
    .i_axi_rready     (i_axi_rready),
    .i_axi_rresp      (o_axi_rresp),
    .i_irq            (o_irq),
    .i_frame_sync     (i_frame_sync),
    .i_desc_valid     (i_desc_valid),
    .i_desc_idle      (i_desc_idle),
    .i_dbru_valid     (i_dbru_valid),
    .i_list_valid     (o_list_valid),
    .i_list_data      (o_list_data),
    .i_list_last      (o_list_last),
    .i_list_ready     (i_list_ready),
    .i_events         (events),
    .i_port_cfg       (port_cfg),
    .i_quiet          (quiet),
    .i_quiet_applied  (quiet_applied),
    .i_quiet_late     (quiet_late),
    .i_replaced       (replaced),
    .i_latency_valid  (latency_valid),
    .i_obs_sync       (obs_sync),
    .i_obs_opens_cycle(obs_opens_cycle),
    .i_commit_valid   (commit_valid),
    .i_commit_armed   (commit_armed),
    .i_commit_taken   (commit_taken),
    .i_commit_refused (commit_refused),
    .i_commit_scaled  (commit_scaled),
    .i_slot_req       (slot_req),
    .i_slot_op        (slot_op),
    .i_slot_wdata     (slot_wdata),
    .i_map_req        (map_req),
    .i_map_op         (map_op),
    .i_req_pop        (req_pop),
    .i_list_done      (list_done_r),
    .i_list_count     (list_count_r),
    .i_list_deferred  (list_deferred_r),
    .i_list_dropped   (list_dropped_r)
);

bind cq_table_engine cq_table_cover u_table_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_init_done(i_init_done),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd_table(i_cmd_table),
    .i_cmd_op   (i_cmd_op),
    .i_busy     (o_busy),
    .i_result   (o_result)
);

bind cq_obs_store cq_obs_cover u_obs_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rd_data_units(o_eng_rd_data.data_units),
    .i_rd_idle_units(o_eng_rd_data.idle_units),
    .i_closed_count (o_closed_count)
);

bind cq_forecast cq_fc_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_fc_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_init_done   (o_init_done),
    .i_fc_valid    (i_fc_valid),
    .i_fc_ready    (o_fc_ready),
    .i_fc_port     (i_fc_port),
    .i_fc_slot     (i_fc_slot),
    .i_fc_bytes    (i_fc_bytes),
    .i_cfg         (i_cfg),
    .i_sync        (i_sync),
    .i_frame_number(i_frame_number),
    .i_rd_hit      (o_rd_hit),
    .i_pass_end    (i_pass_end),
    .i_events      (o_events)
);

bind cq_dba_top cq_fc_stream_cover u_fc_stream_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_fc_valid(i_fc_valid),
    .i_fc_ready(o_fc_ready)
);

// Trim of a burst with FEC in the packer's layout
module cq_packer_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_trim_fec
);

  c_fec_trim : cover property (@(posedge i_clk) i_rst_n && i_trim_fec);

endmodule

bind cq_burst_layout cq_packer_cover u_packer_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_trim_fec(trim_fec)
);

// Rescale of a valid T-CONT's state at a new rate
module cq_rescale_cover
  import cq_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input logic               i_active,
    input logic               i_init,
    input logic [SHIFT_W-1:0] i_shift,
    input cq_state_t          i_state
);

  c_rate_rescale : cover property (@(posedge i_clk)
      i_rst_n && i_valid && i_active && !i_init && i_state.valid && i_shift != i_state.rate_shift);

endmodule

bind cq_rescale cq_rescale_cover u_rescale_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_valid),
    .i_active(i_active),
    .i_init  (i_init),
    .i_shift (i_shift),
    .i_state (i_state)
);

// Doze and cyclic sleep in the estimate pass: modes at the ONU view, probes, forecasts, wakes and
// the low-power PI hold
module cq_power_cover
  import cq_pkg::*;
#(
    parameter int READ_STAGE  = 5,
    parameter int WRITE_STAGE = 25
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    // Request and read stage
    input cq_request_t i_req,
    input logic        i_read_valid,
    input cq_sla_t     i_sla,
    input cq_state_t   i_state,
    input cq_obs_t     i_obs,
    input cq_report_t  i_report,

    // ONU view
    input logic         i_view_valid,
    input logic         i_view_active,
    input cq_onu_view_t i_view,

    // Write stage
    input logic        i_wb,
    input logic        i_write_lowpower,
    input logic        i_write_doze,
    input cq_state_t   i_write_read_state,
    input cq_state_t   i_write_state,
    input cq_scratch_t i_scratch,
    input logic        i_wake
);

  logic known;
  logic observed;
  logic reported;
  logic observed_r[READ_STAGE+1:WRITE_STAGE];
  logic reported_r[READ_STAGE+1:WRITE_STAGE];
  logic view_taken;
  logic written;
  logic hit;
  logic opening;
  logic held;
  logic hold_left;

  // Find the evidence of the observation and report wake rules at the read stage
  assign known = i_read_valid && i_sla.active && i_state.valid;
  assign observed = known && i_req.opens_cycle && !i_obs.invalid && i_state.lp_edge
      && !i_state.awake_cycle && (i_obs.data_units > OBS_W'(i_req.cfg.wake_threshold));
  assign reported = known && (i_report.seq != i_state.dbru_seq) && (i_report.occupancy != '0)
      && i_state.lp_last && i_state.lp_prior;

  // Carry the evidence to the write stage with the T-CONT
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      observed_r[READ_STAGE+1] <= observed;
      reported_r[READ_STAGE+1] <= reported;
      for (int stage = READ_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
        observed_r[stage] <= observed_r[stage-1];
        reported_r[stage] <= reported_r[stage-1];
      end
    end
  end

  // Name the view taken, the forecast hit that the written state records and the hold that an
  // opening leaves
  assign view_taken = i_rst_n && i_view_valid && !i_hold && i_view_active && i_view.lowpower;
  assign written = i_rst_n && i_wb && i_scratch.active;
  assign hit = written && i_write_state.fc_last;
  assign opening = written && i_req.opens_cycle;
  assign held = i_write_read_state.lp_cycle || i_write_read_state.lp_edge;
  assign hold_left = i_write_state.lp_cycle || i_write_state.lp_edge;

  c_power_view_doze : cover property (@(posedge i_clk) view_taken && i_view.doze);
  c_power_view_sleep : cover property (@(posedge i_clk) view_taken && !i_view.doze);
  c_power_probe_doze : cover property (@(posedge i_clk) written && i_scratch.probe && i_write_doze);
  c_power_probe_sleep : cover property (@(posedge i_clk)
      written && i_scratch.probe && !i_write_doze);
  c_power_forecast_doze : cover property (@(posedge i_clk) hit && i_write_lowpower && i_write_doze);
  c_power_forecast_sleep : cover property (@(posedge i_clk)
      hit && i_write_lowpower && !i_write_doze);
  c_power_wake_observation : cover property (@(posedge i_clk)
      i_rst_n && i_wake && observed_r[WRITE_STAGE]);
  c_power_wake_report : cover property (@(posedge i_clk)
      i_rst_n && i_wake && reported_r[WRITE_STAGE]);
  c_power_wake_forecast : cover property (@(posedge i_clk)
      hit && i_wake && !observed_r[WRITE_STAGE] && !reported_r[WRITE_STAGE] && i_write_doze);
  c_power_hold_clear : cover property (@(posedge i_clk) opening && held && !hold_left);

endmodule

bind cq_est_pipe cq_power_cover #(
    .READ_STAGE (READ_STAGE),
    .WRITE_STAGE(WRITE_STAGE)
) u_power_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_hold            (i_hold),
    .i_req             (i_req),
    .i_read_valid      (valid_r[READ_STAGE]),
    .i_sla             (i_sla),
    .i_state           (i_state),
    .i_obs             (i_obs),
    .i_report          (i_report),
    .i_view_valid      (valid_r[CHARGE_STAGE]),
    .i_view_active     (side_r[CHARGE_STAGE].active),
    .i_view            (i_charge),
    .i_wb              (o_wb),
    .i_write_lowpower  (charge_r[WRITE_STAGE].lowpower),
    .i_write_doze      (charge_r[WRITE_STAGE].doze),
    .i_write_read_state(side_r[WRITE_STAGE].state),
    .i_write_state     (o_state),
    .i_scratch         (o_scratch),
    .i_wake            (o_wake)
);

// Wake of an ONU in the clock cycle of a mode write of the same ONU, in the packer config
module cq_power_mode_cover #(
    parameter  int PPE           = 4,
    parameter  int ONUS_PER_PORT = 256,
    localparam int PIE_W         = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int OIDX_W        = $clog2(ONUS_PER_PORT)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_onu_we,
    input logic                    i_onu_mode,
    input logic [PIE_W+OIDX_W-1:0] i_onu_addr,
    input logic                    i_comp_start,
    input logic [       PIE_W-1:0] i_port,
    input logic                    i_wake,
    input logic [      OIDX_W-1:0] i_wake_onu
);

  logic [PIE_W-1:0] port_r;

  // Keep the port of the running computation
  always_ff @(posedge i_clk) begin
    if (i_comp_start) begin
      port_r <= i_port;
    end
  end

  c_power_wake_mode_write : cover property (@(posedge i_clk)
      i_rst_n && i_wake && i_onu_we && i_onu_mode && i_onu_addr == {port_r, i_wake_onu});

endmodule

bind cq_packer_config cq_power_mode_cover #(
    .PPE          (PPE),
    .ONUS_PER_PORT(ONUS_PER_PORT)
) u_power_mode_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_onu_we    (i_onu_we),
    .i_onu_mode  (i_onu_mode),
    .i_onu_addr  (i_onu_addr),
    .i_comp_start(i_comp_start),
    .i_port      (i_port),
    .i_wake      (i_wake),
    .i_wake_onu  (i_wake_onu)
);
