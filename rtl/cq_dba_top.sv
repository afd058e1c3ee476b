// Casiquiare-DBA top level

module cq_dba_top
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = (VARIANT == VARIANT_GPON) ? 16 : 8,
    parameter int TCONTS_PER_PORT = (VARIANT == VARIANT_GPON) ? 512 : 1024,
    parameter int ONUS_PER_PORT = (VARIANT == VARIANT_GPON) ? 128 : 256,
    parameter int ID_W = alloc_id_width(VARIANT),
    parameter int FORECAST_CHANNELS = forecast_channels(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [11:0] i_axi_awaddr,
    input  logic        i_axi_awvalid,
    output logic        o_axi_awready,
    input  logic [31:0] i_axi_wdata,
    input  logic [ 3:0] i_axi_wstrb,
    input  logic        i_axi_wvalid,
    output logic        o_axi_wready,
    output logic [ 1:0] o_axi_bresp,
    output logic        o_axi_bvalid,
    input  logic        i_axi_bready,
    input  logic [11:0] i_axi_araddr,
    input  logic        i_axi_arvalid,
    output logic        o_axi_arready,
    output logic [31:0] o_axi_rdata,
    output logic [ 1:0] o_axi_rresp,
    output logic        o_axi_rvalid,
    input  logic        i_axi_rready,
    output logic        o_irq,

    input logic [NUM_PORTS-1:0] i_frame_sync,

    // Deframer descriptors
    input logic [NUM_PORTS-1:0]                i_desc_valid,
    input logic [NUM_PORTS-1:0][     ID_W-1:0] i_desc_alloc_id,
    input logic [NUM_PORTS-1:0][   UNIT_W-1:0] i_desc_length,
    input logic [NUM_PORTS-1:0]                i_desc_idle,
    input logic [NUM_PORTS-1:0]                i_desc_header_error,
    input logic [NUM_PORTS-1:0]                i_desc_burst_start,
    input logic [NUM_PORTS-1:0][PROFILE_W-1:0] i_desc_profile,
    input logic [NUM_PORTS-1:0]                i_desc_burst_end,
    input logic [NUM_PORTS-1:0]                i_desc_lost,

    // DBRu reports
    input logic [NUM_PORTS-1:0]                  i_dbru_valid,
    input logic [NUM_PORTS-1:0][       ID_W-1:0] i_dbru_alloc_id,
    input logic [NUM_PORTS-1:0][OCCUPANCY_W-1:0] i_dbru_occupancy,
    input logic [NUM_PORTS-1:0]                  i_dbru_crc_error,

    // Forecast records
    input  logic                    i_fc_valid,
    output logic                    o_fc_ready,
    input  logic [      PORT_W-1:0] i_fc_port,
    input  logic [FC_CHANNEL_W-1:0] i_fc_channel,
    input  logic [   FC_SLOT_W-1:0] i_fc_slot,
    input  logic [  FC_BYTES_W-1:0] i_fc_bytes,

    // Allocation lists
    output logic [NUM_PORTS-1:0]             o_list_valid,
    output logic [NUM_PORTS-1:0][BEAT_W-1:0] o_list_data,
    output logic [NUM_PORTS-1:0]             o_list_last,
    input  logic [NUM_PORTS-1:0]             i_list_ready
);

  localparam int PPE = NUM_PORTS / 2;
  localparam int PIE_W = (PPE > 1) ? $clog2(PPE) : 1;
  localparam int LIDX_W = $clog2(TCONTS_PER_PORT);
  localparam int EIDX_W = $clog2(PPE) + LIDX_W;
  localparam int OIDX_W = $clog2(ONUS_PER_PORT);
  localparam int ONU_ADDR_W = PIE_W + OIDX_W;

  // Register file and table access
  cq_port_cfg_t [NUM_PORTS-1:0] port_cfg;
  cq_quiet_t [NUM_PORTS-1:0] quiet;
  logic [NUM_PORTS-1:0][UNIT_W-1:0] guar_cap;
  logic [NUM_PORTS-1:0] quiet_applied;
  logic [NUM_PORTS-1:0] quiet_late;
  cq_port_events_t [NUM_PORTS-1:0] events;
  logic [NUM_PORTS-1:0] replaced;
  logic [NUM_PORTS-1:0] latency_valid;
  logic [NUM_PORTS-1:0][31:0] latency;
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] frame_number;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] assured_scale;
  logic [NUM_PORTS-1:0] overflow_sticky;
  logic [NUM_PORTS-1:0] overflow_clear;
  logic init_done;
  logic regs_init_done;
  cq_fc_cfg_t [NUM_PORTS-1:0] fc_cfg;
  cq_fc_events_t [NUM_PORTS-1:0] fc_events;
  logic fc_init_done;
  logic fc_valid;
  logic fc_ready;

  logic commit_valid;
  logic [NUM_PORTS-1:0] commit_ports;
  logic [NUM_PORTS-1:0] commit_armed;
  logic [NUM_PORTS-1:0] commit_pending;
  logic commit_checking;
  logic [NUM_PORTS-1:0] commit_refused;
  logic [NUM_PORTS-1:0] commit_scaled;
  logic irq_refused;
  logic irq_scaled;
  logic [NUM_PORTS-1:0] shadow_busy;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] pending_scale;
  logic [NUM_PORTS-1:0] commit_taken;

  logic sum_valid;
  logic [PORT_W-1:0] sum_port;
  logic [UNIT_W-1:0] sum_sub_fixed;
  logic [UNIT_W-1:0] sum_sub_assured;
  logic [UNIT_W-1:0] sum_add_fixed;
  logic [UNIT_W-1:0] sum_add_assured;
  logic [ONU_W-1:0] sum_sub_onu;
  logic sum_sub_guaranteed;
  logic [ONU_W-1:0] sum_add_onu;
  logic sum_add_guaranteed;
  logic sla_init_done;
  logic index_valid;
  logic [PORT_W-1:0] index_port;
  logic [ONU_W-1:0] index_onu;
  logic [PROFILE_W-1:0] index_profile;
  logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][UNIT_W-1:0] shadow_gap;
  logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][SHIFT_W-1:0] shadow_shift;
  logic [NUM_PORTS-1:0][NUM_PROFILES-1:0] shadow_fec;
  logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][UNIT_W-1:0] pending_gap;
  logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][SHIFT_W-1:0] pending_shift;
  logic [NUM_PORTS-1:0][NUM_PROFILES-1:0] pending_fec;

  logic [1:0] slot_req;
  cq_slot_op_e [1:0] slot_op;
  logic [1:0] slot_shadow;
  logic [1:0][EIDX_W-1:0] slot_index;
  logic [1:0][TABLE_DATA_W-1:0] slot_wdata;
  logic [1:0] slot_done;
  logic [1:0][TABLE_DATA_W-1:0] slot_rdata;

  logic [NUM_PORTS-1:0] map_req;
  cq_map_op_e map_op;
  logic [ALLOC_ID_W-1:0] map_alloc_id;
  logic [LOCAL_W-1:0] map_index;
  logic [NUM_PORTS-1:0] map_done;
  cq_map_status_e [NUM_PORTS-1:0] map_status;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] map_found_index;

  logic [1:0] onu_we;
  logic [1:0] onu_re;
  logic [ONU_ADDR_W-1:0] onu_addr;
  cq_onu_cfg_t onu_wdata;
  logic onu_mode;
  cq_onu_cfg_t [1:0] onu_rdata;

  // ONU wakes and probes of the engines
  logic [1:0] wake_event;
  logic [1:0][PIE_W-1:0] wake_port;
  logic [1:0] done_in_time;

  // Engine results
  logic [1:0] copy_done;
  logic [1:0][PORT_W-1:0] copy_port;
  logic [1:0] req_valid;
  cq_request_t [1:0] req;
  logic [1:0] req_pop;
  logic [1:0] engine_init_done;

  logic [1:0][PORT_W-1:0] list_port;
  logic [1:0][FRAME_NUM_W-1:0] list_frame;
  logic [1:0] list_start;
  logic [1:0] list_wr_en;
  logic [1:0][SLOT_W-1:0] list_wr_slot;
  cq_record_t [1:0] list_wr_data;
  logic [1:0] list_done;
  logic [1:0][COUNT_W-1:0] list_count;
  logic [1:0][31:0] list_granted;
  logic [1:0][31:0] list_capacity;
  logic [1:0][COUNT_W-1:0] list_deferred;
  logic [1:0][31:0] list_dropped;
  logic [1:0] list_opens_cycle;
  logic [1:0][PORT_FIGURE_W-1:0] list_used;
  logic [1:0][PORT_FIGURE_W-1:0] list_idle;
  logic [1:0][31:0] list_fc_dropped;
  logic [1:0][COUNT_W-1:0] list_probes;

  // Calendar reads and estimate passes of the engines
  logic [1:0] fc_rd_valid;
  logic [1:0][PORT_W-1:0] fc_rd_port;
  logic [1:0][FC_CHANNEL_W-1:0] fc_rd_channel;
  logic [1:0][LOCAL_W-1:0] fc_rd_index;
  logic [1:0][FRAME_NUM_W-1:0] fc_rd_frame;
  logic [1:0] fc_rd_hit;
  logic [1:0][UNIT_W-1:0] fc_rd_units;
  logic [1:0] fc_pass_start;
  logic [1:0] fc_pass_end;
  logic [1:0][PORT_W-1:0] fc_pass_port;
  logic [1:0][FRAME_NUM_W-1:0] fc_pass_frame;

  // Registered list writes towards the list buffers
  logic [1:0][PORT_W-1:0] list_port_r;
  logic [1:0][FRAME_NUM_W-1:0] list_frame_r;
  logic [1:0] list_start_r;
  logic [1:0] list_done_r;
  logic [1:0][COUNT_W-1:0] list_count_r;
  logic [1:0][31:0] list_granted_r;
  logic [1:0][31:0] list_capacity_r;
  logic [1:0][COUNT_W-1:0] list_deferred_r;
  logic [1:0][31:0] list_dropped_r;
  logic [1:0] list_opens_cycle_r;
  logic [1:0][PORT_FIGURE_W-1:0] list_used_r;
  logic [1:0][PORT_FIGURE_W-1:0] list_idle_r;
  logic [1:0][31:0] list_fc_dropped_r;
  logic [1:0][COUNT_W-1:0] list_probes_r;

  // Per-port upstream wiring
  logic [NUM_PORTS-1:0] lookup_valid;
  logic [NUM_PORTS-1:0][ID_W-1:0] lookup_alloc_id;
  logic [NUM_PORTS-1:0] lookup_result_valid;
  logic [NUM_PORTS-1:0] lookup_found;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] lookup_index;
  logic [NUM_PORTS-1:0] acct_lookup_valid;
  logic [NUM_PORTS-1:0][ID_W-1:0] acct_lookup_alloc_id;
  logic [NUM_PORTS-1:0] acct_lookup_ready;
  logic [NUM_PORTS-1:0] acct_lookup_result_valid;
  logic [NUM_PORTS-1:0] acct_lookup_found;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] acct_lookup_index;
  logic [NUM_PORTS-1:0] update_valid;
  cq_obs_update_t [NUM_PORTS-1:0] update;
  logic [NUM_PORTS-1:0] update_ready;
  logic [NUM_PORTS-1:0] map_init_done;
  logic [NUM_PORTS-1:0] obs_init_done;
  logic [NUM_PORTS-1:0] dbru_init_done;
  logic [NUM_PORTS-1:0] obs_closed_unread;

  logic [NUM_PORTS-1:0] obs_sync;
  logic [NUM_PORTS-1:0] obs_opens_cycle;
  logic [NUM_PORTS-1:0] list_sync;
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] list_sync_frame;
  logic [NUM_PORTS-1:0] list_requested;
  logic [NUM_PORTS-1:0] list_enabled;
  logic [NUM_PORTS-1:0] list_miss;
  logic [NUM_PORTS-1:0] list_overrun;
  logic [NUM_PORTS-1:0] acct_overflow;
  logic [NUM_PORTS-1:0] acct_unmapped;
  logic [NUM_PORTS-1:0] acct_header_error;
  logic [NUM_PORTS-1:0] acct_lost;
  logic [NUM_PORTS-1:0] dbru_crc_error;
  logic [NUM_PORTS-1:0] dbru_unmapped;

  // Observation access of the engines
  logic [1:0][PIE_W-1:0] obs_port;
  logic [1:0] obs_rd_en;
  logic [1:0][LIDX_W-1:0] obs_rd_index;
  cq_obs_t [1:0] obs_rd_data;
  logic [1:0] obs_clr_en;
  logic [1:0][LIDX_W-1:0] obs_clr_index;
  logic [1:0][FRAME_CNT_W-1:0] obs_count;
  logic [1:0] obs_read_done;

  logic [1:0][PIE_W-1:0] obs_port_r;
  logic [1:0] obs_rd_en_r;
  logic [1:0][LIDX_W-1:0] obs_rd_index_r;
  logic [1:0] obs_clr_en_r;
  logic [1:0][LIDX_W-1:0] obs_clr_index_r;
  logic [1:0] obs_read_done_r;
  logic [1:0][1:0][PIE_W-1:0] obs_data_port_r;
  cq_obs_t [1:0] obs_rd_data_r;
  cq_obs_t [NUM_PORTS-1:0] port_obs_data;
  logic [NUM_PORTS-1:0][FRAME_CNT_W-1:0] port_obs_count;

  // Report store access of the engines, on the port of o_obs_port
  logic [1:0] report_rd_en;
  logic [1:0][LIDX_W-1:0] report_rd_index;
  cq_report_t [1:0] report_rd_data;
  logic [1:0] report_rd_en_r;
  logic [1:0][LIDX_W-1:0] report_rd_index_r;
  cq_report_t [1:0] report_rd_data_r;
  cq_report_t [NUM_PORTS-1:0] port_report_data;

  assign init_done = (&map_init_done) && (&obs_init_done) && (&dbru_init_done) &&
      (&engine_init_done) && sla_init_done && regs_init_done && fc_init_done;

  cq_regs #(
      .VARIANT          (VARIANT),
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .FORECAST_CHANNELS(FORECAST_CHANNELS)
  ) u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_axi_awaddr        (i_axi_awaddr),
      .i_axi_awvalid       (i_axi_awvalid),
      .o_axi_awready       (o_axi_awready),
      .i_axi_wdata         (i_axi_wdata),
      .i_axi_wstrb         (i_axi_wstrb),
      .i_axi_wvalid        (i_axi_wvalid),
      .o_axi_wready        (o_axi_wready),
      .o_axi_bresp         (o_axi_bresp),
      .o_axi_bvalid        (o_axi_bvalid),
      .i_axi_bready        (i_axi_bready),
      .i_axi_araddr        (i_axi_araddr),
      .i_axi_arvalid       (i_axi_arvalid),
      .o_axi_arready       (o_axi_arready),
      .o_axi_rdata         (o_axi_rdata),
      .o_axi_rresp         (o_axi_rresp),
      .o_axi_rvalid        (o_axi_rvalid),
      .i_axi_rready        (i_axi_rready),
      .o_irq               (o_irq),
      .i_init_done         (init_done),
      .o_init_done         (regs_init_done),
      .i_commit_taken      (commit_taken),
      .i_pending_gap       (pending_gap),
      .i_pending_shift     (pending_shift),
      .i_pending_fec       (pending_fec),
      .o_shadow_gap        (shadow_gap),
      .o_shadow_shift      (shadow_shift),
      .o_shadow_fec        (shadow_fec),
      .o_port_cfg          (port_cfg),
      .o_fc_cfg            (fc_cfg),
      .o_guar_cap          (guar_cap),
      .o_quiet             (quiet),
      .i_quiet_applied     (quiet_applied),
      .i_quiet_late        (quiet_late),
      .i_events            (events),
      .i_replaced          (replaced),
      .i_deferred_valid    (list_done_r),
      .i_deferred_port     (list_port_r),
      .i_deferred_count    (list_deferred_r),
      .i_list_done         (list_done_r),
      .i_list_port         (list_port_r),
      .i_list_granted      (list_granted_r),
      .i_list_capacity     (list_capacity_r),
      .i_list_dropped      (list_dropped_r),
      .i_list_opens        (list_opens_cycle_r),
      .i_list_used         (list_used_r),
      .i_list_idle         (list_idle_r),
      .i_list_fc_dropped   (list_fc_dropped_r),
      .i_list_in_time      (done_in_time),
      .i_list_probes       (list_probes_r),
      .i_wake_event        (wake_event),
      .i_wake_port         (wake_port),
      .i_fc_events         (fc_events),
      .i_latency_valid     (latency_valid),
      .i_latency           (latency),
      .i_frame_number      (frame_number),
      .i_assured_scale     (assured_scale),
      .i_overflow_sticky   (overflow_sticky),
      .o_overflow_clear    (overflow_clear),
      .o_commit_valid      (commit_valid),
      .o_commit_ports      (commit_ports),
      .i_commit_pending    (commit_pending),
      .i_commit_checking   (commit_checking),
      .i_commit_refused    (commit_refused),
      .i_commit_scaled     (commit_scaled),
      .i_irq_refused       (irq_refused),
      .i_irq_scaled        (irq_scaled),
      .i_shadow_busy       (shadow_busy),
      .o_slot_req          (slot_req),
      .o_slot_op           (slot_op),
      .o_slot_shadow       (slot_shadow),
      .o_slot_index        (slot_index),
      .o_slot_wdata        (slot_wdata),
      .i_slot_done         (slot_done),
      .i_slot_rdata        (slot_rdata),
      .o_map_req           (map_req),
      .o_map_op            (map_op),
      .o_map_alloc_id      (map_alloc_id),
      .o_map_index         (map_index),
      .i_map_done          (map_done),
      .i_map_status        (map_status),
      .i_map_index         (map_found_index),
      .o_onu_we            (onu_we),
      .o_onu_re            (onu_re),
      .o_onu_addr          (onu_addr),
      .o_onu_wdata         (onu_wdata),
      .o_onu_mode          (onu_mode),
      .i_onu_rdata         (onu_rdata),
      .o_index_valid       (index_valid),
      .o_index_port        (index_port),
      .o_index_onu         (index_onu),
      .o_index_profile     (index_profile),
      .o_sum_valid         (sum_valid),
      .o_sum_port          (sum_port),
      .o_sum_sub_fixed     (sum_sub_fixed),
      .o_sum_sub_assured   (sum_sub_assured),
      .o_sum_sub_onu       (sum_sub_onu),
      .o_sum_sub_guaranteed(sum_sub_guaranteed),
      .o_sum_add_fixed     (sum_add_fixed),
      .o_sum_add_assured   (sum_add_assured),
      .o_sum_add_onu       (sum_add_onu),
      .o_sum_add_guaranteed(sum_add_guaranteed)
  );

  cq_sla_ctrl #(
      .VARIANT        (VARIANT),
      .NUM_PORTS      (NUM_PORTS),
      .TCONTS_PER_PORT(TCONTS_PER_PORT),
      .ONUS_PER_PORT  (ONUS_PER_PORT)
  ) u_sla_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_init_done         (sla_init_done),
      .i_sum_valid         (sum_valid),
      .i_sum_port          (sum_port),
      .i_sum_sub_fixed     (sum_sub_fixed),
      .i_sum_sub_assured   (sum_sub_assured),
      .i_sum_sub_guaranteed(sum_sub_guaranteed),
      .i_sum_add_fixed     (sum_add_fixed),
      .i_sum_add_assured   (sum_add_assured),
      .i_sum_add_guaranteed(sum_add_guaranteed),
      .i_sum_sub_onu       (sum_sub_onu),
      .i_sum_add_onu       (sum_add_onu),
      .i_index_valid       (index_valid),
      .i_index_port        (index_port),
      .i_index_onu         (index_onu),
      .i_index_profile     (index_profile),
      .i_guar_cap          (guar_cap),
      .i_shadow_gap        (shadow_gap),
      .i_shadow_shift      (shadow_shift),
      .i_shadow_fec        (shadow_fec),
      .i_commit_valid      (commit_valid),
      .i_commit_ports      (commit_ports),
      .i_copy_done         (copy_done),
      .i_copy_port         (copy_port),
      .i_commit_taken      (commit_taken),
      .o_checking          (commit_checking),
      .o_pending           (commit_pending),
      .o_armed             (commit_armed),
      .o_pending_scale     (pending_scale),
      .o_refused           (commit_refused),
      .o_scaled            (commit_scaled),
      .o_irq_refused       (irq_refused),
      .o_irq_scaled        (irq_scaled),
      .o_shadow_busy       (shadow_busy),
      .o_pending_gap       (pending_gap),
      .o_pending_shift     (pending_shift),
      .o_pending_fec       (pending_fec)
  );

  cq_frame_seq #(
      .VARIANT  (VARIANT),
      .NUM_PORTS(NUM_PORTS)
  ) u_frame_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done),
      .i_frame_sync     (i_frame_sync),
      .i_port_cfg       (port_cfg),
      .i_quiet          (quiet),
      .o_quiet_applied  (quiet_applied),
      .o_quiet_late     (quiet_late),
      .i_commit_armed   (commit_armed),
      .o_commit_taken   (commit_taken),
      .i_pending_scale  (pending_scale),
      .o_assured_scale  (assured_scale),
      .i_pending_gap    (pending_gap),
      .i_pending_shift  (pending_shift),
      .i_pending_fec    (pending_fec),
      .o_req_valid      (req_valid),
      .o_req            (req),
      .i_req_pop        (req_pop),
      .i_done           (list_done_r),
      .i_done_port      (list_port_r),
      .o_done_in_time   (done_in_time),
      .o_obs_sync       (obs_sync),
      .o_obs_opens_cycle(obs_opens_cycle),
      .o_list_sync      (list_sync),
      .o_list_frame     (list_sync_frame),
      .o_list_requested (list_requested),
      .o_list_enabled   (list_enabled),
      .o_replaced       (replaced),
      .o_latency_valid  (latency_valid),
      .o_latency        (latency),
      .o_frame_number   (frame_number)
  );

  // Take no record before every init sweep has ended
  assign fc_valid   = i_fc_valid & init_done;
  assign o_fc_ready = fc_ready & init_done;

  cq_forecast #(
      .VARIANT          (VARIANT),
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .FORECAST_CHANNELS(FORECAST_CHANNELS)
  ) u_forecast (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (fc_init_done),
      .i_fc_valid    (fc_valid),
      .o_fc_ready    (fc_ready),
      .i_fc_port     (i_fc_port),
      .i_fc_channel  (i_fc_channel),
      .i_fc_slot     (i_fc_slot),
      .i_fc_bytes    (i_fc_bytes),
      .i_cfg         (fc_cfg),
      .i_sync        (obs_sync),
      .i_frame_number(frame_number),
      .i_rd_valid    (fc_rd_valid),
      .i_rd_port     (fc_rd_port),
      .i_rd_channel  (fc_rd_channel),
      .i_rd_index    (fc_rd_index),
      .i_rd_frame    (fc_rd_frame),
      .o_rd_hit      (fc_rd_hit),
      .o_rd_units    (fc_rd_units),
      .i_pass_start  (fc_pass_start),
      .i_pass_end    (fc_pass_end),
      .i_pass_port   (fc_pass_port),
      .i_pass_frame  (fc_pass_frame),
      .o_events      (fc_events)
  );

  // Upstream path per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int E = p / PPE;
    localparam int P_IN_E = p % PPE;

    logic obs_select;
    logic list_hit;
    logic list_wr_en_r;
    logic [SLOT_W-1:0] list_wr_slot_r;
    cq_record_t list_wr_data_r;

    cq_allocmap #(
        .TCONTS_PER_PORT(TCONTS_PER_PORT),
        .ID_W           (ID_W)
    ) u_allocmap (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .o_init_done      (map_init_done[p]),
        .i_lookup_valid   (lookup_valid[p]),
        .i_lookup_alloc_id(lookup_alloc_id[p]),
        .o_lookup_valid   (lookup_result_valid[p]),
        .o_lookup_found   (lookup_found[p]),
        .o_lookup_index   (lookup_index[p]),
        .i_update_req     (map_req[p]),
        .i_update_op      (map_op),
        .i_update_alloc_id(ID_W'(map_alloc_id)),
        .i_update_index   (map_index),
        .o_update_done    (map_done[p]),
        .o_update_status  (map_status[p]),
        .o_update_index   (map_found_index[p])
    );

    cq_burst_acct #(
        .VARIANT(VARIANT),
        .ID_W   (ID_W)
    ) u_burst_acct (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_init_done        (init_done),
        .i_desc_valid       (i_desc_valid[p]),
        .i_desc_alloc_id    (i_desc_alloc_id[p]),
        .i_desc_length      (i_desc_length[p]),
        .i_desc_idle        (i_desc_idle[p]),
        .i_desc_header_error(i_desc_header_error[p]),
        .i_desc_burst_start (i_desc_burst_start[p]),
        .i_desc_profile     (i_desc_profile[p]),
        .i_desc_burst_end   (i_desc_burst_end[p]),
        .i_desc_lost        (i_desc_lost[p]),
        .i_profile_shift    (port_cfg[p].shift),
        .o_lookup_valid     (acct_lookup_valid[p]),
        .o_lookup_alloc_id  (acct_lookup_alloc_id[p]),
        .i_lookup_ready     (acct_lookup_ready[p]),
        .i_lookup_valid     (acct_lookup_result_valid[p]),
        .i_lookup_found     (acct_lookup_found[p]),
        .i_lookup_index     (acct_lookup_index[p]),
        .o_update_valid     (update_valid[p]),
        .o_update           (update[p]),
        .i_update_ready     (update_ready[p]),
        .o_fifo_overflow    (acct_overflow[p]),
        .o_unmapped         (acct_unmapped[p]),
        .o_header_error     (acct_header_error[p]),
        .o_lost_burst       (acct_lost[p]),
        .o_overflow_sticky  (overflow_sticky[p]),
        .i_overflow_clear   (overflow_clear[p])
    );

    cq_dbru_intake #(
        .VARIANT        (VARIANT),
        .TCONTS_PER_PORT(TCONTS_PER_PORT),
        .ID_W           (ID_W)
    ) u_dbru_intake (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_init_done           (init_done),
        .o_init_done           (dbru_init_done[p]),
        .i_dbru_valid          (i_dbru_valid[p]),
        .i_dbru_alloc_id       (i_dbru_alloc_id[p]),
        .i_dbru_occupancy      (i_dbru_occupancy[p]),
        .i_dbru_crc_error      (i_dbru_crc_error[p]),
        .i_acct_lookup_valid   (acct_lookup_valid[p]),
        .i_acct_lookup_alloc_id(acct_lookup_alloc_id[p]),
        .o_acct_lookup_ready   (acct_lookup_ready[p]),
        .o_acct_lookup_valid   (acct_lookup_result_valid[p]),
        .o_acct_lookup_found   (acct_lookup_found[p]),
        .o_acct_lookup_index   (acct_lookup_index[p]),
        .o_map_lookup_valid    (lookup_valid[p]),
        .o_map_lookup_alloc_id (lookup_alloc_id[p]),
        .i_map_lookup_valid    (lookup_result_valid[p]),
        .i_map_lookup_found    (lookup_found[p]),
        .i_map_lookup_index    (lookup_index[p]),
        .i_eng_rd_en           (report_rd_en_r[E] && obs_select),
        .i_eng_rd_index        (report_rd_index_r[E]),
        .o_eng_rd_data         (port_report_data[p]),
        .o_crc_error           (dbru_crc_error[p]),
        .o_unmapped            (dbru_unmapped[p])
    );

    assign obs_select = obs_port_r[E] == PIE_W'(P_IN_E);

    cq_obs_store #(
        .TCONTS_PER_PORT(TCONTS_PER_PORT)
    ) u_obs_store (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .o_init_done    (obs_init_done[p]),
        .i_update_valid (update_valid[p]),
        .i_update       (update[p]),
        .o_update_ready (update_ready[p]),
        .i_sync         (obs_sync[p]),
        .i_opens_cycle  (obs_opens_cycle[p]),
        .i_eng_rd_en    (obs_rd_en_r[E] && obs_select),
        .i_eng_rd_index (obs_rd_index_r[E]),
        .o_eng_rd_data  (port_obs_data[p]),
        .i_eng_clr_en   (obs_clr_en_r[E] && obs_select),
        .i_eng_clr_index(obs_clr_index_r[E]),
        .o_closed_count (port_obs_count[p]),
        .i_eng_read_done(obs_read_done_r[E] && obs_select),
        .o_closed_unread(obs_closed_unread[p])
    );

    // Register the list writes of each port apart
    // One register driving the buffer RAMs of every port of an engine is too slow, and the
    // enable by port keeps synthesis from merging the copies.
    assign list_hit = list_wr_en[E] && (list_port[E] == PORT_W'(p));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        list_wr_en_r <= 1'b0;
      end else begin
        list_wr_en_r <= list_hit;
      end
    end

    always_ff @(posedge i_clk) begin
      if (list_hit) begin
        list_wr_slot_r <= list_wr_slot[E];
        list_wr_data_r <= list_wr_data[E];
      end
    end

    cq_list_buf u_list_buf (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_sync          (list_sync[p]),
        .i_sync_frame    (list_sync_frame[p]),
        .i_sync_requested(list_requested[p]),
        .i_sync_enabled  (list_enabled[p]),
        .i_wr_start      (list_start_r[E] && (list_port_r[E] == PORT_W'(p))),
        .i_wr_frame      (list_frame_r[E]),
        .i_wr_en         (list_wr_en_r),
        .i_wr_slot       (list_wr_slot_r),
        .i_wr_data       (list_wr_data_r),
        .i_wr_done       (list_done_r[E] && (list_port_r[E] == PORT_W'(p))),
        .i_wr_count      (list_count_r[E]),
        .o_valid         (o_list_valid[p]),
        .o_data          (o_list_data[p]),
        .o_last          (o_list_last[p]),
        .i_ready         (i_list_ready[p]),
        .o_miss          (list_miss[p]),
        .o_overrun       (list_overrun[p])
    );

    always_comb begin
      events[p] = '0;
      events[p].miss = list_miss[p];
      events[p].overrun = list_overrun[p];
      events[p].fifo_overflow = acct_overflow[p];
      events[p].unmapped = acct_unmapped[p];
      events[p].report_unmapped = dbru_unmapped[p];
      events[p].crc_error = dbru_crc_error[p];
      events[p].header_error = acct_header_error[p];
      events[p].lost_burst = acct_lost[p];
      events[p].late_quiet = quiet_late[p];
    end
  end

  // Scheduling engines
  for (genvar e = 0; e < 2; e++) begin : g_engine
    logic sla_rd_en;
    logic sla_rd_bank;
    logic [EIDX_W-1:0] sla_rd_index;
    cq_sla_t sla_rd_data;
    logic sla_wr_en;
    logic sla_wr_bank;
    logic [EIDX_W-1:0] sla_wr_index;
    cq_sla_t sla_wr_data;
    logic table_init_done;
    logic core_init_done;

    cq_sla_table #(
        .ENTRIES(PPE * TCONTS_PER_PORT)
    ) u_sla_table (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .o_init_done(table_init_done),
        .i_rd_en    (sla_rd_en),
        .i_rd_bank  (sla_rd_bank),
        .i_rd_index (sla_rd_index),
        .o_rd_data  (sla_rd_data),
        .i_wr_en    (sla_wr_en),
        .i_wr_bank  (sla_wr_bank),
        .i_wr_index (sla_wr_index),
        .i_wr_data  (sla_wr_data)
    );

    cq_engine #(
        .VARIANT        (VARIANT),
        .ENGINE         (e),
        .NUM_PORTS      (NUM_PORTS),
        .TCONTS_PER_PORT(TCONTS_PER_PORT),
        .ONUS_PER_PORT  (ONUS_PER_PORT)
    ) u_engine (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .o_init_done      (core_init_done),
        .i_req_valid      (req_valid[e]),
        .i_req            (req[e]),
        .o_req_pop        (req_pop[e]),
        .o_sla_rd_en      (sla_rd_en),
        .o_sla_rd_bank    (sla_rd_bank),
        .o_sla_rd_index   (sla_rd_index),
        .i_sla_rd_data    (sla_rd_data),
        .o_sla_wr_en      (sla_wr_en),
        .o_sla_wr_bank    (sla_wr_bank),
        .o_sla_wr_index   (sla_wr_index),
        .o_sla_wr_data    (sla_wr_data),
        .o_obs_port       (obs_port[e]),
        .o_obs_rd_en      (obs_rd_en[e]),
        .o_obs_rd_index   (obs_rd_index[e]),
        .i_obs_rd_data    (obs_rd_data_r[e]),
        .o_obs_clr_en     (obs_clr_en[e]),
        .o_obs_clr_index  (obs_clr_index[e]),
        .i_obs_count      (obs_count[e]),
        .o_obs_read_done  (obs_read_done[e]),
        .o_dbru_rd_en     (report_rd_en[e]),
        .o_dbru_rd_index  (report_rd_index[e]),
        .i_dbru_rd_data   (report_rd_data_r[e]),
        .i_slot_req       (slot_req[e]),
        .i_slot_op        (slot_op[e]),
        .i_slot_shadow    (slot_shadow[e]),
        .i_slot_index     (slot_index[e]),
        .i_slot_wdata     (slot_wdata[e]),
        .o_slot_done      (slot_done[e]),
        .o_slot_rdata     (slot_rdata[e]),
        .i_onu_we         (onu_we[e]),
        .i_onu_re         (onu_re[e]),
        .i_onu_addr       (onu_addr),
        .i_onu_wdata      (onu_wdata),
        .i_onu_mode       (onu_mode),
        .o_onu_rdata      (onu_rdata[e]),
        .o_wake_event     (wake_event[e]),
        .o_wake_port      (wake_port[e]),
        .o_copy_done      (copy_done[e]),
        .o_copy_port      (copy_port[e]),
        .o_list_port      (list_port[e]),
        .o_list_frame     (list_frame[e]),
        .o_list_start     (list_start[e]),
        .o_list_wr_en     (list_wr_en[e]),
        .o_list_wr_slot   (list_wr_slot[e]),
        .o_list_wr_data   (list_wr_data[e]),
        .o_list_done      (list_done[e]),
        .o_list_count     (list_count[e]),
        .o_list_granted   (list_granted[e]),
        .o_list_capacity  (list_capacity[e]),
        .o_list_deferred  (list_deferred[e]),
        .o_list_dropped   (list_dropped[e]),
        .o_list_opens     (list_opens_cycle[e]),
        .o_list_used      (list_used[e]),
        .o_list_idle      (list_idle[e]),
        .o_list_fc_dropped(list_fc_dropped[e]),
        .o_list_probes    (list_probes[e]),
        .o_fc_rd_valid    (fc_rd_valid[e]),
        .o_fc_rd_port     (fc_rd_port[e]),
        .o_fc_rd_channel  (fc_rd_channel[e]),
        .o_fc_rd_index    (fc_rd_index[e]),
        .o_fc_rd_frame    (fc_rd_frame[e]),
        .i_fc_rd_hit      (fc_rd_hit[e]),
        .i_fc_rd_units    (fc_rd_units[e]),
        .o_fc_pass_start  (fc_pass_start[e]),
        .o_fc_pass_end    (fc_pass_end[e]),
        .o_fc_pass_port   (fc_pass_port[e]),
        .o_fc_pass_frame  (fc_pass_frame[e])
    );

    assign engine_init_done[e] = table_init_done && core_init_done;

    // Select the closed count and read data of the engine's port
    always_comb begin
      obs_count[e] = '0;
      obs_rd_data[e] = '0;
      report_rd_data[e] = '0;
      for (int i = 0; i < PPE; i++) begin
        if (obs_port[e] == PIE_W'(i)) obs_count[e] = port_obs_count[e*PPE+i];
        if (obs_data_port_r[e][1] == PIE_W'(i)) begin
          obs_rd_data[e] = port_obs_data[e*PPE+i];
          report_rd_data[e] = port_report_data[e*PPE+i];
        end
      end
    end
  end

  // Register observation and report requests and read data once each way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      obs_port_r <= '0;
      obs_rd_en_r <= '0;
      obs_rd_index_r <= '0;
      obs_clr_en_r <= '0;
      obs_clr_index_r <= '0;
      obs_read_done_r <= '0;
      obs_data_port_r <= '0;
      obs_rd_data_r <= '0;
      report_rd_en_r <= '0;
      report_rd_index_r <= '0;
      report_rd_data_r <= '0;
    end else begin
      obs_port_r <= obs_port;
      obs_rd_en_r <= obs_rd_en;
      obs_rd_index_r <= obs_rd_index;
      obs_clr_en_r <= obs_clr_en;
      obs_clr_index_r <= obs_clr_index;
      obs_read_done_r <= obs_read_done;
      for (int e = 0; e < 2; e++) begin
        obs_data_port_r[e] <= {obs_data_port_r[e][0], obs_port_r[e]};
      end
      obs_rd_data_r <= obs_rd_data;
      report_rd_en_r <= report_rd_en;
      report_rd_index_r <= report_rd_index;
      report_rd_data_r <= report_rd_data;
    end
  end

  // Register list writes towards the list buffers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_port_r <= '0;
      list_frame_r <= '0;
      list_start_r <= '0;
      list_done_r <= '0;
      list_count_r <= '0;
      list_granted_r <= '0;
      list_capacity_r <= '0;
      list_deferred_r <= '0;
      list_dropped_r <= '0;
      list_opens_cycle_r <= '0;
      list_used_r <= '0;
      list_idle_r <= '0;
      list_fc_dropped_r <= '0;
      list_probes_r <= '0;
    end else begin
      list_port_r <= list_port;
      list_frame_r <= list_frame;
      list_start_r <= list_start;
      list_done_r <= list_done;
      list_count_r <= list_count;
      list_granted_r <= list_granted;
      list_capacity_r <= list_capacity;
      list_deferred_r <= list_deferred;
      list_dropped_r <= list_dropped;
      list_opens_cycle_r <= list_opens_cycle;
      list_used_r <= list_used;
      list_idle_r <= list_idle;
      list_fc_dropped_r <= list_fc_dropped;
      list_probes_r <= list_probes;
    end
  end

endmodule
