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

    // ONU config
    input  logic                           i_onu_we,
    input  logic                           i_onu_re,
    input  logic        [PIE_W+OIDX_W-1:0] i_onu_addr,
    input  cq_onu_cfg_t                    i_onu_wdata,
    output cq_onu_cfg_t                    o_onu_rdata,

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
  localparam int PLACE_WRITE_STAGE = FEED_STAGE + PLACE_LATENCY + 2;
  localparam int EST_FIFO_DEPTH = EST_READ_STAGE;
  localparam int PLACE_FIFO_DEPTH = FEED_STAGE + 1;

  // Tables
  localparam int STATE_DEPTH = PPE * TCONTS_PER_PORT / 2;
  localparam int STATE_ADDR_W = $clog2(STATE_DEPTH);
  localparam int SCRATCH_DEPTH = TCONTS_PER_PORT / 2;
  localparam int SCRATCH_ADDR_W = $clog2(SCRATCH_DEPTH);
  localparam logic [STATE_ADDR_W-1:0] SWEEP_LAST = STATE_ADDR_W'(STATE_DEPTH - 1);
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
  logic freeze;
  logic est_hold;
  logic est_done;
  logic layout_start;
  logic finish;
  logic slot_go;
  logic slot_bank;

  // Init sweep
  logic sweep_r;
  logic [STATE_ADDR_W-1:0] sweep_addr_r;

  // Read landing, in real cycles
  logic [RAM_LATENCY-1:0] state_land_r;
  logic [RAM_LATENCY-1:0] state_land_half_r;
  logic [RAM_LATENCY-1:0] sla_land_r;
  logic [RAM_LATENCY-1:0] scratch_land_r;
  logic [RAM_LATENCY-1:0] scratch_land_half_r;
  logic [OBS_LATENCY-1:0] obs_land_r;
  logic [OBS_LATENCY-1:0] report_land_r;

  // RAM ports
  cq_state_t state_rdata[2];
  cq_scratch_t scratch_rdata[2];
  cq_state_t state_landed;
  cq_scratch_t scratch_landed;
  logic [STATE_ADDR_W-1:0] issue_state_addr;
  logic state_wb;
  logic [LIDX_W-1:0] state_wb_index;
  cq_state_t state_wb_data;
  logic scratch_wb;
  logic [LIDX_W-1:0] scratch_wb_index;
  cq_scratch_t scratch_wb_data;

  // Landing queues
  cq_sla_t sla_head;
  cq_state_t state_head;
  cq_obs_t obs_head;
  cq_scratch_t scratch_head;
  cq_report_t report_head;
  logic sla_full;
  logic state_full;
  logic obs_full;
  logic scratch_full;
  logic report_full;
  logic sla_empty;
  logic state_empty;
  logic obs_empty;
  logic scratch_empty;
  logic report_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue fill levels are only checked through the full flags
  logic [$clog2(EST_FIFO_DEPTH+1)-1:0] sla_count;
  logic [$clog2(EST_FIFO_DEPTH+1)-1:0] state_count;
  logic [$clog2(EST_FIFO_DEPTH+1)-1:0] obs_count;
  logic [$clog2(PLACE_FIFO_DEPTH+1)-1:0] scratch_count;
  logic [$clog2(EST_FIFO_DEPTH+1)-1:0] report_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Estimate pass
  logic est_consume;
  logic [LIDX_W-1:0] est_consume_index;
  logic est_wb;
  logic [LIDX_W-1:0] est_wb_index;
  cq_state_t est_state;
  cq_scratch_t est_scratch;
  logic charge_en;
  logic [OIDX_W-1:0] charge_onu;
  logic [CHARGE_W-1:0] charge;
  logic est_take;
  logic [OIDX_W-1:0] est_take_onu;
  logic [UNIT_W-1:0] est_take_units;
  logic [RECORDS_W-1:0] est_take_records;
  logic [CHARGE_W-1:0] est_take_charge;
  logic refused_any;
  logic [LIDX_W-1:0] first_refused;
  logic [FIGURE_W-1:0] granted_sum;
  logic [COUNT_W-1:0] records_taken;
  logic [WEIGHT_SUM_W-1:0] weight_na;
  logic [WEIGHT_SUM_W-1:0] weight_be;
  logic [FIGURE_W-1:0] est_dropped;

  // Surplus rounds
  logic alloc_load;
  logic [UNIT_W-1:0] alloc_capacity;
  logic [COUNT_W-1:0] alloc_free_records;
  logic round_start;
  logic round_later;
  logic round_tier_be;
  logic [QUANTUM_W-1:0] quantum;
  logic [TOTAL_W-1:0] overhead;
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
  logic [WEIGHT_SUM_W-1:0] later_weight;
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
  logic list_wr_en_r;
  logic [SLOT_W-1:0] list_wr_slot_r;
  cq_record_t list_wr_data_r;
  logic [COUNT_W-1:0] written_r;
  logic [COUNT_W-1:0] deferred_r;
  logic [FIGURE_W-1:0] capacity_r;

  // Slot access
  logic slot_sla;
  logic slot_state;
  logic slot_write;
  logic [RAM_LATENCY:0] slot_stage_r;
  logic slot_state_r;
  logic slot_half_r;
  logic [SLOT_DATA_W-1:0] slot_rdata_r;
  logic slot_stats_r;

  // Statistics
  logic stats_init_done;
  logic stats_valid;
  logic stats_slot_done;
  logic [STATS_ENTRY_W-1:0] stats_slot_rdata;

  if (SLOT_DATA_W < STATS_ENTRY_W) begin : g_slot_width_check
    $error("cq_engine slot data is narrower than a statistics entry");
  end

  cq_pass_ctrl #(
      .VARIANT          (VARIANT),
      .ENGINE           (ENGINE),
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .EST_WRITE_STAGE  (EST_WRITE_STAGE),
      .PLACE_WRITE_STAGE(PLACE_WRITE_STAGE),
      .ROUND_WRITE_STAGE(ROUND_WRITE_STAGE)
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
      .o_freeze          (freeze),
      .i_refused_any     (refused_any),
      .i_first_refused   (first_refused),
      .o_est_done        (est_done),
      .i_overhead        (FIGURE_W'(overhead)),
      .i_granted_sum     (granted_sum),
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
      .i_later_weight    (later_weight),
      .i_unmet_any       (unmet_any),
      .i_first_unmet     (first_unmet[LIDX_W-1:0]),
      .i_charged         (round_charged),
      .o_layout_start    (layout_start),
      .i_layout_done     (layout_done),
      .i_place_feed      (place_feed),
      .i_place_records   (place_records),
      .i_records_complete(written_r == expected),
      .o_finish          (finish),
      .i_slot_req        (i_slot_req),
      .i_slot_shadow     (i_slot_shadow),
      .i_slot_index      (i_slot_index),
      .o_slot_go         (slot_go),
      .o_slot_bank       (slot_bank)
  );

  // The PI lane and allocator stall only inside the estimate pass
  assign est_hold = freeze & est_running;

  // Clear every state entry after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == SWEEP_LAST) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_init_done = ~sweep_r & stats_init_done;

  // Decode the slot operation
  assign slot_sla = slot_go & ((i_slot_op == SLOT_SLA_READ) | (i_slot_op == SLOT_SLA_WRITE));
  assign slot_state = slot_go & ((i_slot_op == SLOT_STATE_READ) | (i_slot_op == SLOT_STATE_WRITE));
  assign slot_write = (i_slot_op == SLOT_SLA_WRITE) | (i_slot_op == SLOT_STATE_WRITE);

  // Address the SLA table
  always_comb begin
    o_sla_rd_en = (est_running & issue) | (slot_sla & ~slot_write);
    o_sla_rd_bank = active_bank;
    o_sla_rd_index = EIDX_W'({pie, issue_index});
    o_sla_wr_en = est_consume & req.commit;
    o_sla_wr_bank = ~active_bank;
    o_sla_wr_index = EIDX_W'({pie, est_consume_index});
    o_sla_wr_data = sla_head;
    if (slot_sla) begin
      o_sla_rd_bank = slot_bank;
      o_sla_rd_index = i_slot_index;
      o_sla_wr_en = slot_write;
      o_sla_wr_bank = slot_bank;
      o_sla_wr_index = i_slot_index;
      o_sla_wr_data = cq_sla_t'(i_slot_wdata[SLA_W-1:0]);
    end
  end

  // Address the observation store
  assign o_obs_port = pie;
  assign o_obs_rd_en = est_running & issue & req.opens_cycle;
  assign o_obs_rd_index = issue_index;
  assign o_obs_clr_en = est_wb & req.opens_cycle;
  assign o_obs_clr_index = est_wb_index;
  assign o_obs_read_done = est_done & req.opens_cycle;

  // Read the report store in every estimate pass
  assign o_dbru_rd_en = est_running & issue;
  assign o_dbru_rd_index = issue_index;

  // Follow pass reads to their data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_land_r <= '0;
      state_land_half_r <= '0;
      sla_land_r <= '0;
      scratch_land_r <= '0;
      scratch_land_half_r <= '0;
      obs_land_r <= '0;
      report_land_r <= '0;
    end else begin
      state_land_r <= {state_land_r[RAM_LATENCY-2:0], issue & ~round_running};
      state_land_half_r <= {state_land_half_r[RAM_LATENCY-2:0], issue_index[0]};
      sla_land_r <= {sla_land_r[RAM_LATENCY-2:0], est_running & issue};
      scratch_land_r <= {scratch_land_r[RAM_LATENCY-2:0], (round_running | place_running) & issue};
      scratch_land_half_r <= {scratch_land_half_r[RAM_LATENCY-2:0], issue_index[0]};
      obs_land_r <= {obs_land_r[OBS_LATENCY-2:0], o_obs_rd_en};
      report_land_r <= {report_land_r[OBS_LATENCY-2:0], o_dbru_rd_en};
    end
  end

  assign state_landed   = state_rdata[state_land_half_r[RAM_LATENCY-1]];
  assign scratch_landed = scratch_rdata[scratch_land_half_r[RAM_LATENCY-1]];

  // Select the write-backs of the running pass
  always_comb begin
    state_wb = est_wb | place_wb;
    state_wb_index = est_wb_index;
    state_wb_data = est_state;
    if (place_running) begin
      state_wb_index = place_wb_index;
      state_wb_data  = place_state;
    end
    scratch_wb = est_wb | round_wb;
    scratch_wb_index = est_wb_index;
    scratch_wb_data = est_scratch;
    if (round_running) begin
      scratch_wb_index = round_wb_index;
      scratch_wb_data  = round_scratch;
    end
  end

  assign issue_state_addr = STATE_ADDR_W'({pie, issue_index[LIDX_W-1:1]});

  // State and scratch RAMs, even and odd halves
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic state_read;
    logic state_write;
    logic state_slot;
    logic state_en;
    logic [STATE_ADDR_W-1:0] state_addr;
    cq_state_t state_wdata;
    logic scratch_read;
    logic scratch_write;
    logic [SCRATCH_ADDR_W-1:0] scratch_addr;

    assign state_read = issue & ~round_running & (issue_index[0] == 1'(h));
    assign state_write = state_wb & (state_wb_index[0] == 1'(h));
    assign state_slot = slot_state & (i_slot_index[0] == 1'(h));
    assign state_en = sweep_r | state_read | state_write | state_slot;

    always_comb begin
      if (sweep_r) begin
        state_addr  = sweep_addr_r;
        state_wdata = '0;
      end else if (state_slot) begin
        state_addr  = STATE_ADDR_W'(i_slot_index >> 1);
        state_wdata = cq_state_t'(i_slot_wdata[STATE_W-1:0]);
      end else if (state_write) begin
        state_addr  = STATE_ADDR_W'({pie, state_wb_index[LIDX_W-1:1]});
        state_wdata = state_wb_data;
      end else begin
        state_addr  = issue_state_addr;
        state_wdata = state_wb_data;
      end
    end

    cq_ram_1rw #(
        .DEPTH(STATE_DEPTH),
        .WIDTH(STATE_W)
    ) u_state (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (state_en),
        .i_we   (sweep_r | state_write | (state_slot & slot_write)),
        .i_addr (state_addr),
        .i_wdata(state_wdata),
        .o_rdata(state_rdata[h])
    );

    assign scratch_read = (round_running | place_running) & issue & (issue_index[0] == 1'(h));
    assign scratch_write = scratch_wb & (scratch_wb_index[0] == 1'(h));
    assign scratch_addr = scratch_write ? SCRATCH_ADDR_W'(scratch_wb_index >> 1)
        : SCRATCH_ADDR_W'(issue_index >> 1);

    cq_ram_1rw #(
        .DEPTH(SCRATCH_DEPTH),
        .WIDTH(SCRATCH_W)
    ) u_scratch (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (scratch_read | scratch_write),
        .i_we   (scratch_write),
        .i_addr (scratch_addr),
        .i_wdata(scratch_wb_data),
        .o_rdata(scratch_rdata[h])
    );

`ifndef SYNTHESIS
    // One access per half and cycle
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {state_read, state_write, state_slot}
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(scratch_read && scratch_write));
`endif
  end

  // Queue landed read data until its stage takes it
  cq_fifo #(
      .WIDTH(SLA_W),
      .DEPTH(EST_FIFO_DEPTH)
  ) u_sla_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (sla_land_r[RAM_LATENCY-1]),
      .i_data (i_sla_rd_data),
      .o_full (sla_full),
      .i_pop  (est_consume),
      .o_data (sla_head),
      .o_empty(sla_empty),
      .o_count(sla_count)
  );

  cq_fifo #(
      .WIDTH(STATE_W),
      .DEPTH(EST_FIFO_DEPTH)
  ) u_state_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (state_land_r[RAM_LATENCY-1]),
      .i_data (state_landed),
      .o_full (state_full),
      .i_pop  (est_consume | place_consume),
      .o_data (state_head),
      .o_empty(state_empty),
      .o_count(state_count)
  );

  cq_fifo #(
      .WIDTH(OBS_ENTRY_W),
      .DEPTH(EST_FIFO_DEPTH)
  ) u_obs_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (obs_land_r[OBS_LATENCY-1]),
      .i_data (i_obs_rd_data),
      .o_full (obs_full),
      .i_pop  (est_consume & req.opens_cycle),
      .o_data (obs_head),
      .o_empty(obs_empty),
      .o_count(obs_count)
  );

  cq_fifo #(
      .WIDTH(REPORT_W),
      .DEPTH(EST_FIFO_DEPTH)
  ) u_report_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (report_land_r[OBS_LATENCY-1]),
      .i_data (i_dbru_rd_data),
      .o_full (report_full),
      .i_pop  (est_consume),
      .o_data (report_head),
      .o_empty(report_empty),
      .o_count(report_count)
  );

  cq_fifo #(
      .WIDTH(SCRATCH_W),
      .DEPTH(PLACE_FIFO_DEPTH)
  ) u_scratch_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (scratch_land_r[RAM_LATENCY-1]),
      .i_data (scratch_landed),
      .o_full (scratch_full),
      .i_pop  (round_consume | place_consume),
      .o_data (scratch_head),
      .o_empty(scratch_empty),
      .o_count(scratch_count)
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
      .o_refused_any  (refused_any),
      .o_first_refused(first_refused),
      .o_granted_sum  (granted_sum),
      .o_records_taken(records_taken),
      .o_weight_na    (weight_na),
      .o_weight_be    (weight_be),
      .o_dropped      (est_dropped)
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
      .i_mark_charge (est_take_charge),
      .o_overhead    (overhead),
      .i_load        (alloc_load),
      .i_capacity    (alloc_capacity),
      .i_free_records(alloc_free_records),
      .i_round_start (round_start),
      .i_later       (round_later),
      .i_quantum     (quantum),
      .i_stall       (1'b0),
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
      .o_dropped         (place_dropped)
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
      .i_onu_re        (i_onu_re),
      .i_onu_addr      (i_onu_addr),
      .i_onu_wdata     (i_onu_wdata),
      .o_onu_rdata     (o_onu_rdata),
      .i_comp_start    (comp_start),
      .i_port          (pie),
      .i_gap           (req.cfg.gap),
      .i_quiet_start   (req.quiet_start),
      .i_quiet_end     (req.quiet_end),
      .i_spill         (req.spill),
      .i_onu_start     (onu_start),
      .i_charge_en     (charge_en),
      .i_charge_onu    (charge_onu),
      .o_charge        (charge),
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_wr_en_r <= 1'b0;
      written_r <= '0;
      deferred_r <= '0;
      capacity_r <= '0;
    end else begin
      list_wr_en_r <= packer_rec_valid;
      if (comp_start) begin
        written_r <= '0;
      end else if (list_wr_en_r) begin
        written_r <= written_r + 1'b1;
      end
      if (layout_done) begin
        deferred_r <= packer_deferred;
        capacity_r <= capacity_base - FIGURE_W'(packer_gap_total);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    list_wr_slot_r <= packer_rec_slot;
    list_wr_data_r <= packer_rec;
  end

  // Return slot read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_stage_r <= '0;
      slot_state_r <= 1'b0;
      slot_stats_r <= 1'b0;
      slot_half_r  <= 1'b0;
    end else begin
      slot_stage_r <= {slot_stage_r[RAM_LATENCY-1:0], slot_go};
      if (slot_go) begin
        slot_state_r <= slot_state;
        slot_stats_r <= ~slot_sla & ~slot_state;
        slot_half_r  <= i_slot_index[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_stage_r[RAM_LATENCY-1]) begin
      slot_rdata_r <= slot_state_r ? SLOT_DATA_W'(state_rdata[slot_half_r])
          : SLOT_DATA_W'(i_sla_rd_data);
    end
  end

  assign o_slot_done = slot_stage_r[RAM_LATENCY];
  assign o_slot_rdata = slot_stats_r ? SLOT_DATA_W'(stats_slot_rdata) : slot_rdata_r;

  // Drive the list and commit outputs
  assign o_copy_done = est_done & req.commit;
  assign o_copy_port = req.port;
  assign o_list_port = req.port;
  assign o_list_frame = req.frame;
  assign o_list_start = comp_start;
  assign o_list_wr_en = list_wr_en_r;
  assign o_list_wr_slot = list_wr_slot_r;
  assign o_list_wr_data = list_wr_data_r;
  assign o_list_done = finish;
  assign o_list_count = written_r;
  assign o_list_granted = FIGURE_W'(packer_granted);
  assign o_list_capacity = capacity_r;
  assign o_list_deferred = deferred_r;
  assign o_list_dropped = est_dropped + place_dropped;

`ifndef SYNTHESIS
  // Landed data never overflows its queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sla_land_r[RAM_LATENCY-1] |-> !sla_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_land_r[RAM_LATENCY-1] |-> !state_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) obs_land_r[OBS_LATENCY-1] |-> !obs_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scratch_land_r[RAM_LATENCY-1] |-> !scratch_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_land_r[OBS_LATENCY-1] |-> !report_full);

  // Data waits for its stage, never the other way round
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      est_consume |-> !sla_empty && !state_empty && !report_empty
      && (!req.opens_cycle || !obs_empty));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_consume |-> !scratch_empty && !state_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_consume |-> !scratch_empty);

  // Queues empty between passes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comp_start |-> sla_empty && state_empty && obs_empty && scratch_empty && report_empty);

  // Reports are read only by the estimate pass, which never reads one half twice in a row
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dbru_rd_en |-> est_running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dbru_rd_en ##1 o_dbru_rd_en |-> o_dbru_rd_index[0] != $past(
      o_dbru_rd_index[0]
  ));

  // Statistics take input only in a pass that opens a DBA cycle, and answer with the slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stats_valid |-> est_running && req.opens_cycle);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stats_slot_done |-> o_slot_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_done && slot_stats_r |-> stats_slot_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_list_done |-> o_list_opens == req.opens_cycle);

  // Slot only between estimate and placement accesses
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_go |-> !(issue && (est_running || place_running)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_go && (est_running || place_running) |-> freeze);

  // Slot access only after the sweep
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !slot_go && !issue);

  // One accumulate source at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(est_take && round_acc));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_acc |-> round_running);

  // Placed records counted at the end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish |-> (written_r == expected) && (written_r <= packer_records_used));

  // A deferred burst places nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      packer_place_valid && packer_place_deferred |-> packer_place_units == '0);
`endif

endmodule
