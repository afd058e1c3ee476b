// Scheduling engine

module cq_engine
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ENGINE = 0,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    localparam int PPE = NUM_PORTS / 2,
    localparam int PIE_W = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int LIDX_W = $clog2(TCONTS_PER_PORT),
    localparam int EIDX_W = $clog2(PPE) + LIDX_W,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int SLOT_DATA_W = TABLE_DATA_W,
    localparam int FIGURE_W = 32
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Requests
    input  logic        i_req_valid,
    input  cq_request_t i_req,
    output logic        o_req_pop,

    // SLA table
    output logic                 o_sla_rd_en,
    output logic                 o_sla_rd_bank,
    output logic    [EIDX_W-1:0] o_sla_rd_index,
    input  cq_sla_t              i_sla_rd_data,
    output logic                 o_sla_wr_en,
    output logic                 o_sla_wr_bank,
    output logic    [EIDX_W-1:0] o_sla_wr_index,
    output cq_sla_t              o_sla_wr_data,

    // Observation store
    output logic    [      PIE_W-1:0] o_obs_port,
    output logic                      o_obs_rd_en,
    output logic    [     LIDX_W-1:0] o_obs_rd_index,
    input  cq_obs_t                   i_obs_rd_data,
    output logic                      o_obs_clr_en,
    output logic    [     LIDX_W-1:0] o_obs_clr_index,
    input  logic    [FRAME_CNT_W-1:0] i_obs_count,
    output logic                      o_obs_read_done,

    // Report store, of the port on o_obs_port
    output logic                    o_dbru_rd_en,
    output logic       [LIDX_W-1:0] o_dbru_rd_index,
    input  cq_report_t              i_dbru_rd_data,

    // Forecast calendar reads and estimate pass bounds
    output logic                    o_fc_rd_valid,
    output logic [      PORT_W-1:0] o_fc_rd_port,
    output logic [FC_CHANNEL_W-1:0] o_fc_rd_channel,
    output logic [     LOCAL_W-1:0] o_fc_rd_index,
    output logic [ FRAME_NUM_W-1:0] o_fc_rd_frame,
    input  logic                    i_fc_rd_hit,
    input  logic [      UNIT_W-1:0] i_fc_rd_units,
    output logic                    o_fc_pass_start,
    output logic                    o_fc_pass_end,
    output logic [      PORT_W-1:0] o_fc_pass_port,
    output logic [ FRAME_NUM_W-1:0] o_fc_pass_frame,

    // Software slot
    input  logic                          i_slot_req,
    input  cq_slot_op_e                   i_slot_op,
    input  logic                          i_slot_shadow,
    input  logic        [     EIDX_W-1:0] i_slot_index,
    // Only the entry bits of the slot word are written
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [SLOT_DATA_W-1:0] i_slot_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_slot_done,
    output logic        [SLOT_DATA_W-1:0] o_slot_rdata,

    // ONU config, i_onu_mode with i_onu_we writing the mode alone
    input  logic                           i_onu_we,
    input  logic                           i_onu_mode,
    input  logic                           i_onu_re,
    input  logic        [PIE_W+OIDX_W-1:0] i_onu_addr,
    input  cq_onu_cfg_t                    i_onu_wdata,
    output cq_onu_cfg_t                    o_onu_rdata,

    // Wake flag set
    output logic             o_wake_event,
    output logic [PIE_W-1:0] o_wake_port,

    // Commit
    output logic              o_copy_done,
    output logic [PORT_W-1:0] o_copy_port,

    // List writes
    output logic       [     PORT_W-1:0] o_list_port,
    output logic       [FRAME_NUM_W-1:0] o_list_frame,
    output logic                         o_list_start,
    output logic                         o_list_wr_en,
    output logic       [     SLOT_W-1:0] o_list_wr_slot,
    output cq_record_t                   o_list_wr_data,
    output logic                         o_list_done,
    output logic       [    COUNT_W-1:0] o_list_count,
    output logic       [   FIGURE_W-1:0] o_list_granted,
    output logic       [   FIGURE_W-1:0] o_list_capacity,
    output logic       [    COUNT_W-1:0] o_list_deferred,
    output logic       [   FIGURE_W-1:0] o_list_dropped,
    output logic       [   FIGURE_W-1:0] o_list_fc_dropped,
    output logic       [    COUNT_W-1:0] o_list_probes,
    output logic                         o_list_opens,
    output logic       [   FIGURE_W-1:0] o_list_used,
    output logic       [   FIGURE_W-1:0] o_list_idle
);

  // Pipeline stages, counted in unfrozen cycles after the read
  localparam int EST_READ_STAGE = OBS_LATENCY + 1;
  localparam int EST_DBRU_STAGE = EST_READ_STAGE + PI_LATENCY;
  localparam int EST_GUAR_STAGE = EST_DBRU_STAGE + DBRU_LATENCY;
  localparam int EST_WRITE_STAGE = EST_GUAR_STAGE + GUAR_LATENCY;
  localparam int FEED_STAGE = RAM_LATENCY + 1;
  localparam int ROUND_WRITE_STAGE = FEED_STAGE + SURPLUS_LATENCY;
  localparam int ROUND_LEAD = FEED_STAGE + 1;
  localparam int PLACE_WRITE_STAGE = FEED_STAGE + PLACE_LATENCY + 2;
  localparam int EST_FIFO_DEPTH = EST_READ_STAGE;
  localparam int PLACE_FIFO_DEPTH = FEED_STAGE + 1;

  // Record and figure widths
  localparam int RECORDS_W = 2;
  localparam int TOTAL_W = 24;
  localparam int CHARGE_W = UNIT_W + 1;

  if (EST_WRITE_STAGE % 2 == 0 || PLACE_WRITE_STAGE % 2 == 0 || ROUND_WRITE_STAGE % 2 == 0)
  begin : g_stage_check
    $error("cq_engine write-back distances must be odd");
  end

  // Sequencer
  cq_request_t req;
  logic [PIE_W-1:0] pie;
  logic comp_start;
  logic active_bank;
  logic [OIDX_W-1:0] onu_start;
  logic [COUNT_W-1:0] budget;
  logic [UNIT_W-1:0] grant_cap;
  logic [FIGURE_W-1:0] capacity_base;
  logic est_running;
  logic round_running;
  logic place_running;
  logic issue;
  logic [LIDX_W-1:0] issue_index;
  logic est_first;
  logic freeze;
  logic est_hold;
  logic est_done;
  logic layout_start;
  logic finish;
  logic slot_go;
  logic slot_bank;

  // State and scratch tables, even and odd halves
  logic state_init_done;
  cq_state_t [1:0] state_rdata;
  cq_scratch_t [1:0] scratch_rdata;

  // Landing queue heads
  cq_sla_t sla_head;
  cq_state_t state_head;
  cq_obs_t obs_head;
  cq_scratch_t scratch_head;
  cq_report_t report_head;

  // Estimate pass
  logic est_consume;
  logic [LIDX_W-1:0] est_consume_index;
  logic est_wb;
  logic [LIDX_W-1:0] est_wb_index;
  cq_state_t est_state;
  cq_scratch_t est_scratch;
  logic charge_en;
  logic [OIDX_W-1:0] charge_onu;
  cq_onu_view_t charge;
  logic est_take;
  logic [OIDX_W-1:0] est_take_onu;
  logic [UNIT_W-1:0] est_take_units;
  logic [RECORDS_W-1:0] est_take_records;
  logic [CHARGE_W-1:0] est_take_charge;
  logic est_take_fec;
  logic [SHIFT_W-1:0] est_take_shift;
  logic est_take_ploam;
  logic refused_any;
  logic [LIDX_W-1:0] first_refused;
  logic [COUNT_W-1:0] records_taken;
  logic [COST_SUM_W-1:0] weight_na;
  logic [COST_SUM_W-1:0] weight_be;
  logic [FIGURE_W-1:0] est_dropped;
  logic [FIGURE_W-1:0] est_fc_dropped;
  logic est_wake;
  logic [OIDX_W-1:0] est_wake_onu;

  // Surplus rounds
  logic alloc_load;
  logic [UNIT_W-1:0] alloc_capacity;
  logic [COUNT_W-1:0] alloc_free_records;
  logic round_start;
  logic round_later;
  logic round_tier_be;
  logic [QUANTUM_W-1:0] quantum;
  logic [FIGURE_W-1:0] charges;
  logic round_hold;
  logic round_consume;
  logic feed_valid;
  logic [LOCAL_W-1:0] feed_index;
  logic feed_active;
  logic [WEIGHT_W-1:0] feed_weight;
  logic [UNIT_W-1:0] feed_residual;
  logic signed [DEFICIT_W-1:0] feed_deficit;
  logic [UNIT_W-1:0] feed_grant;
  logic [RECORDS_W-1:0] feed_records;
  logic [OIDX_W-1:0] feed_onu;
  logic [CHARGE_W-1:0] feed_charge;
  logic feed_fec;
  logic [SHIFT_W-1:0] feed_shift;
  logic feed_ploam;
  logic decided_valid;
  logic [LOCAL_W-1:0] decided_index;
  logic [UNIT_W-1:0] decided_given;
  logic [UNIT_W-1:0] decided_grant;
  logic [RECORDS_W-1:0] decided_records;
  logic [UNIT_W-1:0] decided_residual;
  logic signed [DEFICIT_W-1:0] decided_deficit;
  /* verilator lint_off UNUSEDSIGNAL */
  // Unmet T-CONTs matter only through the first one of the round
  logic decided_unmet;
  // The records left after the rounds are not needed by the layout
  logic [COUNT_W-1:0] free_records_left;
  // Local indices of a reduced build use the low bits only
  logic [LOCAL_W-1:0] first_unmet;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [UNIT_W-1:0] capacity_left;
  logic [COST_SUM_W-1:0] later_weight;
  logic unmet_any;
  logic [UNIT_W-1:0] round_charged;
  logic round_wb;
  logic [LIDX_W-1:0] round_wb_index;
  cq_scratch_t round_scratch;
  logic round_acc;
  logic [OIDX_W-1:0] round_acc_onu;
  logic [UNIT_W-1:0] round_acc_units;
  logic [RECORDS_W-1:0] round_acc_records;

  // Placement pass
  logic place_consume;
  logic place_feed;
  logic [OIDX_W-1:0] place_onu;
  logic [UNIT_W-1:0] place_units;
  logic [RECORDS_W-1:0] place_records;
  logic [ALLOC_ID_W-1:0] place_alloc_id;
  logic place_dbru;
  logic place_wb;
  logic [LIDX_W-1:0] place_wb_index;
  cq_state_t place_state;
  logic [COUNT_W-1:0] expected;
  logic [FIGURE_W-1:0] place_dropped;
  logic [FIGURE_W-1:0] place_fc_dropped;
  logic [COUNT_W-1:0] place_probes;

  // Packer
  logic layout_done;
  logic [COUNT_W-1:0] packer_deferred;
  logic [TOTAL_W-1:0] packer_gap_total;
  /* verilator lint_off UNUSEDSIGNAL */
  // The list count comes from the records written
  logic [COUNT_W-1:0] packer_records_used;
  /* verilator lint_on UNUSEDSIGNAL */
  logic packer_acc;
  logic [OIDX_W-1:0] packer_acc_onu;
  logic [UNIT_W-1:0] packer_acc_units;
  logic [RECORDS_W-1:0] packer_acc_records;
  logic packer_place_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The placed units carry the answer, the deferral flag is only checked
  logic packer_place_deferred;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [UNIT_W-1:0] packer_place_units;
  logic packer_rec_valid;
  logic [SLOT_W-1:0] packer_rec_slot;
  cq_record_t packer_rec;
  logic [TOTAL_W-1:0] packer_granted;

  // List figures
  logic [COUNT_W-1:0] written;

  // Slot access
  logic slot_state;
  logic slot_write;

  // Statistics
  logic stats_init_done;
  logic stats_valid;
  logic stats_slot_done;
  logic [STATS_ENTRY_W-1:0] stats_slot_rdata;

  cq_pass_ctrl #(
      .VARIANT          (VARIANT),
      .ENGINE           (ENGINE),
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .EST_WRITE_STAGE  (EST_WRITE_STAGE),
      .PLACE_WRITE_STAGE(PLACE_WRITE_STAGE),
      .ROUND_WRITE_STAGE(ROUND_WRITE_STAGE),
      .ROUND_LEAD       (ROUND_LEAD)
  ) u_pass_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (o_init_done),
      .i_req             (i_req),
      .i_req_valid       (i_req_valid),
      .o_req_pop         (o_req_pop),
      .o_req             (req),
      .o_port_in_engine  (pie),
      .o_comp_start      (comp_start),
      .o_active_bank     (active_bank),
      .o_onu_start       (onu_start),
      .o_budget          (budget),
      .o_grant_cap       (grant_cap),
      .o_capacity_base   (capacity_base),
      .o_est_running     (est_running),
      .o_place_running   (place_running),
      .o_issue           (issue),
      .o_issue_index     (issue_index),
      .o_est_first       (est_first),
      .o_freeze          (freeze),
      .i_refused_any     (refused_any),
      .i_first_refused   (first_refused),
      .o_est_done        (est_done),
      .i_charges         (charges),
      .i_records_taken   (records_taken),
      .i_weight_na       (weight_na),
      .i_weight_be       (weight_be),
      .o_alloc_load      (alloc_load),
      .o_capacity        (alloc_capacity),
      .o_free_records    (alloc_free_records),
      .i_capacity_left   (capacity_left),
      .o_round_start     (round_start),
      .o_round_later     (round_later),
      .o_round_tier_be   (round_tier_be),
      .o_quantum         (quantum),
      .o_round_running   (round_running),
      .i_round_hold      (round_hold),
      .i_later_weight    (later_weight),
      .i_unmet_any       (unmet_any),
      .i_first_unmet     (first_unmet[LIDX_W-1:0]),
      .i_charged         (round_charged),
      .o_layout_start    (layout_start),
      .i_layout_done     (layout_done),
      .i_place_feed      (place_feed),
      .i_place_records   (place_records),
      .i_records_complete(written == expected),
      .o_finish          (finish),
      .i_slot_req        (i_slot_req),
      .i_slot_shadow     (i_slot_shadow),
      .i_slot_index      (i_slot_index),
      .o_slot_go         (slot_go),
      .o_slot_bank       (slot_bank)
  );

  // The PI lane and allocator stall only inside the estimate pass
  assign est_hold = freeze & est_running;

  // Share the SLA table between the estimate pass and the slot
  cq_slot_access #(
      .NUM_PORTS      (NUM_PORTS),
      .TCONTS_PER_PORT(TCONTS_PER_PORT)
  ) u_slot_access (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_slot_go          (slot_go),
      .i_slot_bank        (slot_bank),
      .i_slot_op          (i_slot_op),
      .i_slot_index       (i_slot_index),
      .i_slot_wdata       (i_slot_wdata),
      .o_slot_state       (slot_state),
      .o_slot_write       (slot_write),
      .o_slot_done        (o_slot_done),
      .o_slot_rdata       (o_slot_rdata),
      .i_port_in_engine   (pie),
      .i_active_bank      (active_bank),
      .i_est_running      (est_running),
      .i_issue            (issue),
      .i_issue_index      (issue_index),
      .i_commit           (req.commit),
      .i_est_consume      (est_consume),
      .i_est_consume_index(est_consume_index),
      .i_sla_head         (sla_head),
      .o_sla_rd_en        (o_sla_rd_en),
      .o_sla_rd_bank      (o_sla_rd_bank),
      .o_sla_rd_index     (o_sla_rd_index),
      .i_sla_rd_data      (i_sla_rd_data),
      .o_sla_wr_en        (o_sla_wr_en),
      .o_sla_wr_bank      (o_sla_wr_bank),
      .o_sla_wr_index     (o_sla_wr_index),
      .o_sla_wr_data      (o_sla_wr_data),
      .i_state_rdata      (state_rdata),
      .i_stats_done       (stats_slot_done),
      .i_stats_rdata      (stats_slot_rdata)
  );

  // Address the observation store
  assign o_obs_port = pie;
  assign o_obs_rd_en = est_running & issue & req.opens_cycle;
  assign o_obs_rd_index = issue_index;
  assign o_obs_clr_en = est_wb & req.opens_cycle;
  assign o_obs_clr_index = est_wb_index;
  assign o_obs_read_done = est_done & req.opens_cycle;

  // Address the calendar with the T-CONT the estimate pass consumes
  assign o_fc_rd_port = req.port;
  assign o_fc_rd_index = LOCAL_W'(est_consume_index);
  assign o_fc_rd_frame = req.frame;
  assign o_fc_pass_start = est_first;
  assign o_fc_pass_end = est_done;
  assign o_fc_pass_port = req.port;
  assign o_fc_pass_frame = req.frame;

  // Read the report store in every estimate pass
  assign o_dbru_rd_en = est_running & issue;
  assign o_dbru_rd_index = issue_index;

  // Hold the T-CONT state and scratch entries
  cq_state_store #(
      .NUM_PORTS      (NUM_PORTS),
      .TCONTS_PER_PORT(TCONTS_PER_PORT)
  ) u_state_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (state_init_done),
      .i_port_in_engine(pie),
      .i_issue         (issue),
      .i_issue_index   (issue_index),
      .i_round_running (round_running),
      .i_place_running (place_running),
      .i_est_wb        (est_wb),
      .i_est_wb_index  (est_wb_index),
      .i_est_state     (est_state),
      .i_est_scratch   (est_scratch),
      .i_round_wb      (round_wb),
      .i_round_wb_index(round_wb_index),
      .i_round_scratch (round_scratch),
      .i_place_wb      (place_wb),
      .i_place_wb_index(place_wb_index),
      .i_place_state   (place_state),
      .i_slot_state    (slot_state),
      .i_slot_write    (slot_write),
      .i_slot_index    (i_slot_index),
      .i_slot_wdata    (cq_state_t'(i_slot_wdata[STATE_W-1:0])),
      .o_state_rdata   (state_rdata),
      .o_scratch_rdata (scratch_rdata)
  );

  assign o_init_done = state_init_done & stats_init_done;

  // Queue landed read data until its stage takes it
  cq_land_queues #(
      .EST_DEPTH  (EST_FIFO_DEPTH),
      .PLACE_DEPTH(PLACE_FIFO_DEPTH)
  ) u_land_queues (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue        (issue),
      .i_issue_half   (issue_index[0]),
      .i_est_running  (est_running),
      .i_round_running(round_running),
      .i_place_running(place_running),
      .i_obs_rd_en    (o_obs_rd_en),
      .i_dbru_rd_en   (o_dbru_rd_en),
      .i_sla_rd_data  (i_sla_rd_data),
      .i_state_rdata  (state_rdata),
      .i_scratch_rdata(scratch_rdata),
      .i_obs_rd_data  (i_obs_rd_data),
      .i_dbru_rd_data (i_dbru_rd_data),
      .i_comp_start   (comp_start),
      .i_opens_cycle  (req.opens_cycle),
      .i_est_consume  (est_consume),
      .i_round_consume(round_consume),
      .i_place_consume(place_consume),
      .o_sla_head     (sla_head),
      .o_state_head   (state_head),
      .o_obs_head     (obs_head),
      .o_report_head  (report_head),
      .o_scratch_head (scratch_head)
  );


  cq_est_pipe #(
      .VARIANT        (VARIANT),
      .TCONTS_PER_PORT(TCONTS_PER_PORT),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .READ_STAGE     (EST_READ_STAGE),
      .DBRU_STAGE     (EST_DBRU_STAGE),
      .GUAR_STAGE     (EST_GUAR_STAGE),
      .WRITE_STAGE    (EST_WRITE_STAGE)
  ) u_est_pipe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req          (req),
      .i_comp_start   (comp_start),
      .i_budget       (budget),
      .i_grant_cap    (grant_cap),
      .i_hold         (est_hold),
      .i_issue        (est_running & issue),
      .i_issue_index  (issue_index),
      .o_consume      (est_consume),
      .o_consume_index(est_consume_index),
      .i_sla          (sla_head),
      .i_state        (state_head),
      .i_obs          (obs_head),
      .i_obs_count    (i_obs_count),
      .i_report       (report_head),
      .o_fc_rd_valid  (o_fc_rd_valid),
      .o_fc_rd_channel(o_fc_rd_channel),
      .i_fc_rd_hit    (i_fc_rd_hit),
      .i_fc_rd_units  (i_fc_rd_units),
      .o_charge_en    (charge_en),
      .o_charge_onu   (charge_onu),
      .i_charge       (charge),
      .o_wb           (est_wb),
      .o_wb_index     (est_wb_index),
      .o_state        (est_state),
      .o_scratch      (est_scratch),
      .o_take         (est_take),
      .o_take_onu     (est_take_onu),
      .o_take_units   (est_take_units),
      .o_take_records (est_take_records),
      .o_take_charge  (est_take_charge),
      .o_take_fec     (est_take_fec),
      .o_take_shift   (est_take_shift),
      .o_take_ploam   (est_take_ploam),
      .o_refused_any  (refused_any),
      .o_first_refused(first_refused),
      .o_records_taken(records_taken),
      .o_weight_na    (weight_na),
      .o_weight_be    (weight_be),
      .o_dropped      (est_dropped),
      .o_fc_dropped   (est_fc_dropped),
      .o_wake         (est_wake),
      .o_wake_onu     (est_wake_onu)
  );

  // Add the closed observations of a pass that opens a DBA cycle to the statistics
  assign stats_valid = est_consume & req.opens_cycle;

  cq_stats #(
      .NUM_PORTS      (NUM_PORTS),
      .TCONTS_PER_PORT(TCONTS_PER_PORT)
  ) u_stats (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (stats_init_done),
      .i_stall          (est_hold),
      .i_comp_start     (comp_start),
      .i_opens_cycle    (req.opens_cycle),
      .i_valid          (stats_valid),
      .i_index          (EIDX_W'({pie, est_consume_index})),
      .i_granted        (state_head.valid ? state_head.cycle_granted : '0),
      .i_used           (obs_head.data_units),
      .i_idle           (obs_head.idle_units),
      .o_sum_opens_cycle(o_list_opens),
      .o_sum_used       (o_list_used),
      .o_sum_idle       (o_list_idle),
      .i_slot_go        (slot_go),
      .i_slot_op        (i_slot_op),
      .i_slot_index     (i_slot_index),
      .o_slot_done      (stats_slot_done),
      .o_slot_rdata     (stats_slot_rdata)
  );

  cq_round_pipe #(
      .TCONTS_PER_PORT(TCONTS_PER_PORT),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .FEED_STAGE     (FEED_STAGE)
  ) u_round_pipe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (round_hold),
      .i_issue         (round_running & issue),
      .i_issue_index   (issue_index),
      .i_tier_be       (round_tier_be),
      .o_consume       (round_consume),
      .i_scratch       (scratch_head),
      .o_alloc_valid   (feed_valid),
      .o_alloc_index   (feed_index),
      .o_alloc_active  (feed_active),
      .o_alloc_weight  (feed_weight),
      .o_alloc_residual(feed_residual),
      .o_alloc_deficit (feed_deficit),
      .o_alloc_grant   (feed_grant),
      .o_alloc_records (feed_records),
      .o_alloc_onu     (feed_onu),
      .o_alloc_charge  (feed_charge),
      .o_alloc_fec     (feed_fec),
      .o_alloc_shift   (feed_shift),
      .o_alloc_ploam   (feed_ploam),
      .i_alloc_valid   (decided_valid),
      .i_alloc_index   (decided_index),
      .i_alloc_given   (decided_given),
      .i_alloc_grant   (decided_grant),
      .i_alloc_records (decided_records),
      .i_alloc_residual(decided_residual),
      .i_alloc_deficit (decided_deficit),
      .o_wb            (round_wb),
      .o_wb_index      (round_wb_index),
      .o_scratch       (round_scratch),
      .o_acc_valid     (round_acc),
      .o_acc_onu       (round_acc_onu),
      .o_acc_units     (round_acc_units),
      .o_acc_records   (round_acc_records)
  );

  cq_surplus_alloc #(
      .VARIANT      (VARIANT),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_surplus_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_comp_start  (comp_start),
      .i_mark_valid  (est_take),
      .i_mark_onu    (est_take_onu),
      .i_mark_units  (est_take_units),
      .i_mark_charge (est_take_charge),
      .i_mark_fec    (est_take_fec),
      .i_mark_shift  (est_take_shift),
      .i_mark_ploam  (est_take_ploam),
      .o_charges     (charges),
      .i_load        (alloc_load),
      .i_capacity    (alloc_capacity),
      .i_free_records(alloc_free_records),
      .i_round_start (round_start),
      .i_later       (round_later),
      .i_quantum     (quantum),
      .i_stall       (1'b0),
      .o_hold        (round_hold),
      .i_valid       (feed_valid),
      .i_index       (feed_index),
      .i_active      (feed_active),
      .i_weight      (feed_weight),
      .i_residual    (feed_residual),
      .i_deficit     (feed_deficit),
      .i_grant       (feed_grant),
      .i_records     (feed_records),
      .i_onu         (feed_onu),
      .i_charge      (feed_charge),
      .i_fec         (feed_fec),
      .i_shift       (feed_shift),
      .i_ploam       (feed_ploam),
      .o_valid       (decided_valid),
      .o_index       (decided_index),
      .o_given       (decided_given),
      .o_grant       (decided_grant),
      .o_records     (decided_records),
      .o_residual    (decided_residual),
      .o_deficit     (decided_deficit),
      .o_unmet       (decided_unmet),
      .o_capacity    (capacity_left),
      .o_free_records(free_records_left),
      .o_later_weight(later_weight),
      .o_unmet_any   (unmet_any),
      .o_first_unmet (first_unmet),
      .o_charged     (round_charged)
  );

  cq_place_pipe #(
      .VARIANT        (VARIANT),
      .TCONTS_PER_PORT(TCONTS_PER_PORT),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .FEED_STAGE     (FEED_STAGE)
  ) u_place_pipe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_comp_start      (comp_start),
      .i_freeze          (freeze),
      .i_issue           (place_running & issue),
      .i_issue_index     (issue_index),
      .o_consume         (place_consume),
      .i_state           (state_head),
      .i_scratch         (scratch_head),
      .o_feed            (place_feed),
      .o_feed_onu        (place_onu),
      .o_feed_units      (place_units),
      .o_feed_records    (place_records),
      .o_feed_alloc_id   (place_alloc_id),
      .o_feed_dbru       (place_dbru),
      .i_answer_valid    (packer_place_valid),
      .i_answer_units    (packer_place_units),
      .o_wb              (place_wb),
      .o_wb_index        (place_wb_index),
      .o_state           (place_state),
      .o_records_expected(expected),
      .o_dropped         (place_dropped),
      .o_fc_dropped      (place_fc_dropped),
      .o_probes          (place_probes)
  );

  // Accumulate guaranteed and surplus takings per ONU
  assign packer_acc = est_take | round_acc;
  assign packer_acc_onu = round_running ? round_acc_onu : est_take_onu;
  assign packer_acc_units = round_running ? round_acc_units : est_take_units;
  assign packer_acc_records = round_running ? round_acc_records : est_take_records;

  cq_burst_packer #(
      .VARIANT      (VARIANT),
      .PPE          (PPE),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_burst_packer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_onu_we        (i_onu_we),
      .i_onu_mode      (i_onu_mode),
      .i_onu_re        (i_onu_re),
      .i_onu_addr      (i_onu_addr),
      .i_onu_wdata     (i_onu_wdata),
      .o_onu_rdata     (o_onu_rdata),
      .i_comp_start    (comp_start),
      .i_commit        (req.commit),
      .i_port          (pie),
      .i_frame         (req.frame),
      .i_doze_log2     (req.cfg.doze_log2),
      .i_sleep_log2    (req.cfg.sleep_log2),
      .i_gap           (req.cfg.gap),
      .i_shift         (req.cfg.shift),
      .i_fec           (req.cfg.fec),
      .i_quiet_start   (req.quiet_start),
      .i_quiet_end     (req.quiet_end),
      .i_spill         (req.spill),
      .i_onu_start     (onu_start),
      .i_charge_en     (charge_en),
      .i_charge_onu    (charge_onu),
      .o_onu_view      (charge),
      .i_wake          (est_wake),
      .i_wake_onu      (est_wake_onu),
      .o_wake_event    (o_wake_event),
      .o_wake_port     (o_wake_port),
      .i_acc_valid     (packer_acc),
      .i_acc_onu       (packer_acc_onu),
      .i_acc_units     (packer_acc_units),
      .i_acc_records   (packer_acc_records),
      .i_acc_surplus   (round_running),
      .i_layout_start  (layout_start),
      .o_layout_done   (layout_done),
      .o_deferred_count(packer_deferred),
      .o_gap_total     (packer_gap_total),
      .o_records_used  (packer_records_used),
      .i_place_valid   (place_feed),
      .i_place_onu     (place_onu),
      .i_place_units   (place_units),
      .i_place_records (place_records),
      .i_place_alloc_id(place_alloc_id),
      .i_place_dbru    (place_dbru),
      .o_place_valid   (packer_place_valid),
      .o_place_deferred(packer_place_deferred),
      .o_place_units   (packer_place_units),
      .o_rec_valid     (packer_rec_valid),
      .o_rec_slot      (packer_rec_slot),
      .o_rec           (packer_rec),
      .o_granted_units (packer_granted)
  );

  // Pass records to the list buffer and count them
  cq_list_stage #(
      .TOTAL_W (TOTAL_W),
      .FIGURE_W(FIGURE_W)
  ) u_list_stage (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_comp_start   (comp_start),
      .i_rec_valid    (packer_rec_valid),
      .i_rec_slot     (packer_rec_slot),
      .i_rec          (packer_rec),
      .i_layout_done  (layout_done),
      .i_deferred     (packer_deferred),
      .i_gap_total    (packer_gap_total),
      .i_capacity_base(capacity_base),
      .o_wr_en        (o_list_wr_en),
      .o_wr_slot      (o_list_wr_slot),
      .o_wr_data      (o_list_wr_data),
      .o_count        (written),
      .o_deferred     (o_list_deferred),
      .o_capacity     (o_list_capacity)
  );

  // Drive the list and commit outputs
  assign o_copy_done = est_done & req.commit;
  assign o_copy_port = req.port;
  assign o_list_port = req.port;
  assign o_list_frame = req.frame;
  assign o_list_start = comp_start;
  assign o_list_done = finish;
  assign o_list_count = written;
  assign o_list_granted = FIGURE_W'(packer_granted);
  assign o_list_dropped = est_dropped + place_dropped;
  assign o_list_fc_dropped = est_fc_dropped + place_fc_dropped;
  assign o_list_probes = place_probes;

`ifndef SYNTHESIS
  // Reports are read only by the estimate pass, which never reads one half twice in a row
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dbru_rd_en |-> est_running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dbru_rd_en ##1 o_dbru_rd_en |-> o_dbru_rd_index[0] != $past(
      o_dbru_rd_index[0]
  ));

  // Calendar reads only inside the estimate pass and between its bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fc_rd_valid |-> est_running && !freeze);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fc_pass_start |-> est_running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fc_pass_end |-> !est_running);

  // Statistics take input only in a pass that opens a DBA cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stats_valid |-> est_running && req.opens_cycle);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_list_done |-> o_list_opens == req.opens_cycle);

  // Slot only between estimate and placement accesses
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_go |-> !(issue && (est_running || place_running)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_go && (est_running || place_running) |-> freeze);

  // Slot access only after the sweep
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !state_init_done |-> !slot_go && !issue);

  // One accumulate source at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(est_take && round_acc));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_acc |-> round_running);

  // Placed records counted at the end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish |-> (written == expected) && (written <= packer_records_used));

  // A deferred burst places nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      packer_place_valid && packer_place_deferred |-> packer_place_units == '0);
`endif

endmodule
