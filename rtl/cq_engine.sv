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
    localparam int SLOT_DATA_W = 128,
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
    output logic       [    COUNT_W-1:0] o_list_deferred
);

  // Pipeline stages, counted in unfrozen cycles after the read
  localparam int EST_READ_STAGE = OBS_LATENCY + 1;
  localparam int EST_GUAR_STAGE = EST_READ_STAGE + PI_LATENCY;
  localparam int EST_WRITE_STAGE = EST_GUAR_STAGE + GUAR_LATENCY;
  localparam int PLACE_FEED_STAGE = RAM_LATENCY + 1;
  localparam int PLACE_ANSWER_STAGE = PLACE_FEED_STAGE + PLACE_LATENCY + 1;
  localparam int PLACE_WRITE_STAGE = PLACE_ANSWER_STAGE + 1;
  localparam int EST_FIFO_DEPTH = EST_READ_STAGE;
  localparam int PLACE_FIFO_DEPTH = PLACE_FEED_STAGE + 1;
  localparam int ANSWER_FIFO_DEPTH = PLACE_LATENCY + 2;

  // Tables
  localparam int STATE_DEPTH = PPE * TCONTS_PER_PORT / 2;
  localparam int STATE_ADDR_W = $clog2(STATE_DEPTH);
  localparam int SCRATCH_DEPTH = TCONTS_PER_PORT / 2;
  localparam int SCRATCH_ADDR_W = $clog2(SCRATCH_DEPTH);
  localparam logic [STATE_ADDR_W-1:0] SWEEP_LAST = STATE_ADDR_W'(STATE_DEPTH - 1);
  localparam logic [UNIT_W:0] FRAME = (UNIT_W + 1)'(frame_units(VARIANT));
  localparam int INTERVAL_W = 3;
  localparam int RECORDS_W = 2;
  localparam int TOTAL_W = 24;
  localparam logic [UNIT_W-1:0] SPLIT = UNIT_W'(split_units(VARIANT));
  localparam logic [UNIT_W:0] TWO_SPLITS = (UNIT_W + 1)'(2 * split_units(VARIANT));

  if (EST_WRITE_STAGE % 2 == 0 || PLACE_WRITE_STAGE % 2 == 0) begin : g_stage_check
    $error("cq_engine write-back distances must be odd");
  end

  // Estimate results kept for placement
  typedef struct packed {
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [OIDX_W-1:0]     onu;
    logic                  dbru;
    logic                  took;
    logic [RECORDS_W-1:0]  records;
    logic [UNIT_W-1:0]     grant;
  } scratch_t;

  localparam int SCRATCH_W = $bits(scratch_t);

  // T-CONT figures carried past the PI lane
  typedef struct packed {
    logic                        active;
    logic                        reporting;
    logic [OIDX_W-1:0]           onu;
    logic [ALLOC_ID_W-1:0]       alloc_id;
    logic [UNIT_W-1:0]           fixed_size;
    logic [INTERVAL_W-1:0]       fixed_interval;
    logic [INTERVAL_W-1:0]       countdown;
    logic [UNIT_W-1:0]           carry;
    logic [UNIT_W-1:0]           last_grant;
    logic signed [DEFICIT_W-1:0] deficit_na;
    logic signed [DEFICIT_W-1:0] deficit_be;
    logic [SEQ_W-1:0]            dbru_seq;
    logic [AGE_W-1:0]            dbru_age;
  } est_side_t;

  // Placement figures up to the write-back
  typedef struct packed {
    logic              took;
    logic [UNIT_W-1:0] grant;
    logic [UNIT_W:0]   carry_sum;
    cq_state_t         state;
  } place_side_t;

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

  // RAM ports
  cq_state_t state_rdata[2];
  scratch_t scratch_rdata[2];
  cq_state_t state_landed;
  scratch_t scratch_landed;
  logic [STATE_ADDR_W-1:0] issue_state_addr;
  logic state_wb;
  logic [LIDX_W-1:0] state_wb_index;
  cq_state_t state_wb_data;

  // Landing queues
  cq_sla_t sla_head;
  cq_state_t state_head;
  cq_obs_t obs_head;
  scratch_t scratch_head;
  logic [UNIT_W-1:0] answer_head;
  logic sla_full;
  logic state_full;
  logic obs_full;
  logic scratch_full;
  logic answer_full;
  logic sla_empty;
  logic state_empty;
  logic obs_empty;
  logic scratch_empty;
  logic answer_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue fill levels are only checked through the full flags
  logic [$clog2(EST_FIFO_DEPTH+1)-1:0] sla_count;
  logic [$clog2(EST_FIFO_DEPTH+1)-1:0] state_count;
  logic [$clog2(EST_FIFO_DEPTH+1)-1:0] obs_count;
  logic [$clog2(PLACE_FIFO_DEPTH+1)-1:0] scratch_count;
  logic [$clog2(ANSWER_FIFO_DEPTH+1)-1:0] answer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Estimate pipeline
  logic est_valid_r[1:EST_WRITE_STAGE];
  logic [LIDX_W-1:0] est_index_r[1:EST_WRITE_STAGE];
  est_side_t est_side_r[EST_READ_STAGE+1:EST_WRITE_STAGE];
  logic [INTEGRAL_W-1:0] est_integral_r[EST_GUAR_STAGE+1:EST_WRITE_STAGE];
  logic [UNIT_W-1:0] est_demand_r[EST_GUAR_STAGE+1:EST_WRITE_STAGE];
  logic est_consume;
  logic est_init;
  est_side_t est_side;
  // The allocator inputs ride along to the write stage unused
  /* verilator lint_off UNUSEDSIGNAL */
  est_side_t est_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic est_wb;
  cq_state_t est_state;
  scratch_t est_scratch;
  logic [OBS_W:0] gsum;
  logic [OBS_W:0] isum;

  // PI lane and allocator results
  logic lane_valid;
  logic [INTEGRAL_W-1:0] lane_integral;
  logic [UNIT_W-1:0] lane_demand;
  logic [UNIT_W-1:0] lane_assured_scaled;
  /* verilator lint_off UNUSEDSIGNAL */
  // The bounds are checked inside the lane
  logic [UNIT_W-1:0] lane_lo;
  logic [UNIT_W-1:0] lane_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  logic guar_valid;
  logic [LOCAL_W-1:0] guar_index;
  logic [INTERVAL_W-1:0] guar_countdown;
  logic [UNIT_W-1:0] guar_grant;
  logic [RECORDS_W-1:0] guar_records;
  logic guar_took;
  logic [UNIT_W-1:0] guar_carry;
  logic [UNIT_W-1:0] guar_last_grant;
  logic refused_any;
  // Local indices of a reduced build use the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LOCAL_W-1:0] first_refused;
  /* verilator lint_on UNUSEDSIGNAL */

  // Placement pipeline
  logic place_valid_r[1:PLACE_WRITE_STAGE];
  logic [LIDX_W-1:0] place_index_r[1:PLACE_WRITE_STAGE];
  place_side_t place_side_r[PLACE_FEED_STAGE+1:PLACE_ANSWER_STAGE];
  logic place_write_r;
  cq_state_t place_state_r;
  logic place_consume;
  logic place_feed;
  logic answer_pop;
  place_side_t answer_side;
  logic [UNIT_W:0] carry_left;
  logic [RECORDS_W-1:0] placed_records;
  cq_state_t answer_state;
  logic place_wb;
  logic [UNIT_W:0] carry_sum;
  place_side_t place_side;

  // Packer
  logic layout_done;
  logic [COUNT_W-1:0] packer_deferred;
  logic [TOTAL_W-1:0] packer_gap_total;
  /* verilator lint_off UNUSEDSIGNAL */
  // The list count comes from the records written
  logic [COUNT_W-1:0] packer_records_used;
  /* verilator lint_on UNUSEDSIGNAL */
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
  logic [COUNT_W-1:0] expected_r;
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

  cq_pass_ctrl #(
      .VARIANT          (VARIANT),
      .ENGINE           (ENGINE),
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .EST_WRITE_STAGE  (EST_WRITE_STAGE),
      .PLACE_WRITE_STAGE(PLACE_WRITE_STAGE)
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
      .i_first_refused   (first_refused[LIDX_W-1:0]),
      .o_est_done        (est_done),
      .o_layout_start    (layout_start),
      .i_layout_done     (layout_done),
      .i_place_feed      (place_feed),
      .i_place_records   (scratch_head.records),
      .i_records_complete(written_r == expected_r),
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

  assign o_init_done = ~sweep_r;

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
    o_sla_wr_index = EIDX_W'({pie, est_index_r[EST_READ_STAGE]});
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
  assign o_obs_clr_index = est_index_r[EST_WRITE_STAGE];
  assign o_obs_read_done = est_done & req.opens_cycle;

  // Follow pass reads to their data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_land_r <= '0;
      state_land_half_r <= '0;
      sla_land_r <= '0;
      scratch_land_r <= '0;
      scratch_land_half_r <= '0;
      obs_land_r <= '0;
    end else begin
      state_land_r <= {state_land_r[RAM_LATENCY-2:0], issue};
      state_land_half_r <= {state_land_half_r[RAM_LATENCY-2:0], issue_index[0]};
      sla_land_r <= {sla_land_r[RAM_LATENCY-2:0], est_running & issue};
      scratch_land_r <= {scratch_land_r[RAM_LATENCY-2:0], place_running & issue};
      scratch_land_half_r <= {scratch_land_half_r[RAM_LATENCY-2:0], issue_index[0]};
      obs_land_r <= {obs_land_r[OBS_LATENCY-2:0], o_obs_rd_en};
    end
  end

  assign state_landed   = state_rdata[state_land_half_r[RAM_LATENCY-1]];
  assign scratch_landed = scratch_rdata[scratch_land_half_r[RAM_LATENCY-1]];

  // Select the state write-back of the running pass
  always_comb begin
    state_wb = est_wb | place_wb;
    state_wb_index = est_index_r[EST_WRITE_STAGE];
    state_wb_data = est_state;
    if (place_running) begin
      state_wb_index = place_index_r[PLACE_WRITE_STAGE];
      state_wb_data  = place_state_r;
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

    assign state_read = issue & (issue_index[0] == 1'(h));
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

    assign scratch_read = place_running & issue & (issue_index[0] == 1'(h));
    assign scratch_write = est_wb & (est_index_r[EST_WRITE_STAGE][0] == 1'(h));
    assign scratch_addr = scratch_write ? SCRATCH_ADDR_W'(est_index_r[EST_WRITE_STAGE] >> 1)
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
        .i_wdata(est_scratch),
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
      .WIDTH(SCRATCH_W),
      .DEPTH(PLACE_FIFO_DEPTH)
  ) u_scratch_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (scratch_land_r[RAM_LATENCY-1]),
      .i_data (scratch_landed),
      .o_full (scratch_full),
      .i_pop  (place_consume),
      .o_data (scratch_head),
      .o_empty(scratch_empty),
      .o_count(scratch_count)
  );

  cq_fifo #(
      .WIDTH(UNIT_W),
      .DEPTH(ANSWER_FIFO_DEPTH)
  ) u_answer_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (packer_place_valid),
      .i_data (packer_place_units),
      .o_full (answer_full),
      .i_pop  (answer_pop),
      .o_data (answer_head),
      .o_empty(answer_empty),
      .o_count(answer_count)
  );

  // Advance the estimate pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= EST_WRITE_STAGE; stage++) begin
        est_valid_r[stage] <= 1'b0;
      end
    end else if (!est_hold) begin
      est_valid_r[1] <= est_running & issue;
      for (int stage = 2; stage <= EST_WRITE_STAGE; stage++) begin
        est_valid_r[stage] <= est_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!est_hold) begin
      est_index_r[1] <= issue_index;
      for (int stage = 2; stage <= EST_WRITE_STAGE; stage++) begin
        est_index_r[stage] <= est_index_r[stage-1];
      end
      est_side_r[EST_READ_STAGE+1] <= est_side;
      for (int stage = EST_READ_STAGE + 2; stage <= EST_WRITE_STAGE; stage++) begin
        est_side_r[stage] <= est_side_r[stage-1];
      end
      est_integral_r[EST_GUAR_STAGE+1] <= lane_integral;
      est_demand_r[EST_GUAR_STAGE+1]   <= lane_demand;
      for (int stage = EST_GUAR_STAGE + 2; stage <= EST_WRITE_STAGE; stage++) begin
        est_integral_r[stage] <= est_integral_r[stage-1];
        est_demand_r[stage]   <= est_demand_r[stage-1];
      end
    end
  end

  // Take the SLA entry, state and observation of one T-CONT
  assign est_consume = est_valid_r[EST_READ_STAGE] & ~est_hold;
  assign est_init = sla_head.active & ~state_head.valid;

  always_comb begin
    est_side.active = sla_head.active;
    est_side.reporting = sla_head.reporting;
    est_side.onu = OIDX_W'(sla_head.onu);
    est_side.alloc_id = sla_head.alloc_id;
    est_side.fixed_size = sla_head.fixed_size;
    est_side.fixed_interval = sla_head.fixed_interval;
    est_side.countdown = state_head.fixed_countdown;
    est_side.carry = state_head.carry;
    est_side.last_grant = state_head.last_grant;
    est_side.deficit_na = state_head.deficit_na;
    est_side.deficit_be = state_head.deficit_be;
    est_side.dbru_seq = state_head.dbru_seq;
    est_side.dbru_age = state_head.dbru_age;
    if (est_init) begin
      est_side.countdown = '0;
      est_side.carry = '0;
      est_side.last_grant = '0;
      est_side.deficit_na = '0;
      est_side.deficit_be = '0;
      est_side.dbru_seq = '0;
      est_side.dbru_age = '0;
    end
  end

  // Sum the closed observation
  always_comb begin
    gsum = '0;
    isum = '0;
    if (req.opens_cycle) begin
      gsum = (OBS_W + 1)'(obs_head.data_units) + (OBS_W + 1)'(obs_head.idle_units);
      isum = (OBS_W + 1)'(obs_head.idle_units);
    end
  end

  cq_pi_lane #(
      .VARIANT(VARIANT)
  ) u_pi_lane (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_stall              (est_hold),
      .i_valid              (est_valid_r[EST_READ_STAGE]),
      .i_init               (est_init),
      .i_update             (sla_head.active & req.opens_cycle),
      .i_freeze             (req.opens_cycle & obs_head.invalid),
      .i_gsum               (gsum),
      .i_isum               (isum),
      .i_count              (i_obs_count),
      .i_fixed_size         (sla_head.fixed_size),
      .i_fixed_interval     (sla_head.fixed_interval),
      .i_assured            (sla_head.assured),
      .i_maximum            (sla_head.maximum),
      .i_scale              (req.assured_scale),
      .i_idle_setpoint      (req.cfg.idle_setpoint),
      .i_saturation_setpoint(req.cfg.saturation_setpoint),
      .i_kp                 (req.cfg.kp),
      .i_ki                 (req.cfg.ki),
      .i_integral           (state_head.integral),
      .i_demand             (state_head.demand),
      .o_valid              (lane_valid),
      .o_integral           (lane_integral),
      .o_demand             (lane_demand),
      .o_assured_scaled     (lane_assured_scaled),
      .o_lo                 (lane_lo),
      .o_hi                 (lane_hi)
  );

  cq_guar_alloc #(
      .VARIANT(VARIANT)
  ) u_guar_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (est_hold),
      .i_pass_start    (comp_start),
      .i_budget        (budget),
      .i_valid         (est_valid_r[EST_GUAR_STAGE]),
      .i_index         (LOCAL_W'(est_index_r[EST_GUAR_STAGE])),
      .i_active        (est_side_r[EST_GUAR_STAGE].active),
      .i_fixed_size    (est_side_r[EST_GUAR_STAGE].fixed_size),
      .i_fixed_interval(est_side_r[EST_GUAR_STAGE].fixed_interval),
      .i_countdown     (est_side_r[EST_GUAR_STAGE].countdown),
      .i_assured_scaled(lane_assured_scaled),
      .i_demand        (lane_demand),
      .i_carry         (est_side_r[EST_GUAR_STAGE].carry),
      .i_grant_cap     (grant_cap),
      .o_valid         (guar_valid),
      .o_index         (guar_index),
      .o_countdown     (guar_countdown),
      .o_grant         (guar_grant),
      .o_records       (guar_records),
      .o_took          (guar_took),
      .o_carry         (guar_carry),
      .o_last_grant    (guar_last_grant),
      .o_refused_any   (refused_any),
      .o_first_refused (first_refused)
  );

  // Write back state and scratch of the estimate
  assign est_last = est_side_r[EST_WRITE_STAGE];
  assign est_wb   = est_valid_r[EST_WRITE_STAGE] & ~est_hold;

  always_comb begin
    est_state.valid = est_last.active;
    est_state.integral = est_integral_r[EST_WRITE_STAGE];
    est_state.demand = est_demand_r[EST_WRITE_STAGE];
    est_state.fixed_countdown = est_last.countdown;
    est_state.carry = est_last.carry;
    est_state.deficit_na = est_last.deficit_na;
    est_state.deficit_be = est_last.deficit_be;
    est_state.dbru_seq = est_last.dbru_seq;
    est_state.dbru_age = est_last.dbru_age;
    est_state.last_grant = est_last.last_grant;
    if (est_last.active) begin
      est_state.fixed_countdown = guar_countdown;
      est_state.carry = guar_carry;
      est_state.last_grant = guar_last_grant;
    end
    est_scratch.alloc_id = est_last.alloc_id;
    est_scratch.onu = est_last.onu;
    est_scratch.dbru = est_last.reporting;
    est_scratch.took = guar_took;
    est_scratch.records = guar_records;
    est_scratch.grant = guar_grant;
  end

  // Advance the placement pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= PLACE_WRITE_STAGE; stage++) begin
        place_valid_r[stage] <= 1'b0;
      end
      place_write_r <= 1'b0;
    end else if (!freeze) begin
      place_valid_r[1] <= place_running & issue;
      for (int stage = 2; stage <= PLACE_WRITE_STAGE; stage++) begin
        place_valid_r[stage] <= place_valid_r[stage-1];
      end
      place_write_r <= answer_side.took & (answer_head != answer_side.grant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!freeze) begin
      place_index_r[1] <= issue_index;
      for (int stage = 2; stage <= PLACE_WRITE_STAGE; stage++) begin
        place_index_r[stage] <= place_index_r[stage-1];
      end
      place_side_r[PLACE_FEED_STAGE+1] <= place_side;
      for (int stage = PLACE_FEED_STAGE + 2; stage <= PLACE_ANSWER_STAGE; stage++) begin
        place_side_r[stage] <= place_side_r[stage-1];
      end
      place_state_r <= answer_state;
    end
  end

  // Feed a T-CONT that took records to the packer
  assign place_consume = place_valid_r[PLACE_FEED_STAGE] & ~freeze;
  assign place_feed = place_consume & scratch_head.took;
  assign carry_sum = (UNIT_W + 1)'(state_head.carry) + (UNIT_W + 1)'(scratch_head.grant);

  // Carry the grant and the state to the packer's answer
  always_comb begin
    place_side.took = scratch_head.took;
    place_side.grant = scratch_head.grant;
    place_side.carry_sum = carry_sum;
    place_side.state = state_head;
  end

  // Take the placed grant and write back the part left over
  assign answer_side = place_side_r[PLACE_ANSWER_STAGE];
  assign answer_pop  = place_valid_r[PLACE_ANSWER_STAGE] & ~freeze & answer_side.took;
  assign carry_left  = answer_side.carry_sum - (UNIT_W + 1)'(answer_head);

  always_comb begin
    answer_state = answer_side.state;
    answer_state.carry = (carry_left > FRAME) ? FRAME[UNIT_W-1:0] : carry_left[UNIT_W-1:0];
    answer_state.last_grant = answer_head;
  end

  // Count the records of the placed grant
  always_comb begin
    if ({1'b0, answer_head} > TWO_SPLITS) begin
      placed_records = 2'd3;
    end else if (answer_head > SPLIT) begin
      placed_records = 2'd2;
    end else if (answer_head != '0) begin
      placed_records = 2'd1;
    end else begin
      placed_records = 2'd0;
    end
  end

  assign place_wb = place_valid_r[PLACE_WRITE_STAGE] & ~freeze & place_write_r;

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
      .i_acc_valid     (est_wb & guar_took),
      .i_acc_onu       (est_last.onu),
      .i_acc_units     (guar_grant),
      .i_acc_records   (guar_records),
      .i_layout_start  (layout_start),
      .o_layout_done   (layout_done),
      .o_deferred_count(packer_deferred),
      .o_gap_total     (packer_gap_total),
      .o_records_used  (packer_records_used),
      .i_place_valid   (place_feed),
      .i_place_onu     (scratch_head.onu),
      .i_place_units   (scratch_head.grant),
      .i_place_records (scratch_head.records),
      .i_place_alloc_id(scratch_head.alloc_id),
      .i_place_dbru    (scratch_head.dbru),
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
      expected_r <= '0;
      deferred_r <= '0;
      capacity_r <= '0;
    end else begin
      list_wr_en_r <= packer_rec_valid;
      if (comp_start) begin
        written_r  <= '0;
        expected_r <= '0;
      end else begin
        if (list_wr_en_r) begin
          written_r <= written_r + 1'b1;
        end
        if (answer_pop) begin
          expected_r <= expected_r + COUNT_W'(placed_records);
        end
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
      slot_half_r  <= 1'b0;
    end else begin
      slot_stage_r <= {slot_stage_r[RAM_LATENCY-1:0], slot_go};
      if (slot_go) begin
        slot_state_r <= slot_state;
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
  assign o_slot_rdata = slot_rdata_r;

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

`ifndef SYNTHESIS
  // Landed data never overflows its queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sla_land_r[RAM_LATENCY-1] |-> !sla_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_land_r[RAM_LATENCY-1] |-> !state_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) obs_land_r[OBS_LATENCY-1] |-> !obs_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scratch_land_r[RAM_LATENCY-1] |-> !scratch_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) packer_place_valid |-> !answer_full);

  // Data waits for its stage, never the other way round
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      est_consume |-> !sla_empty && !state_empty && (!req.opens_cycle || !obs_empty));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_consume |-> !scratch_empty && !state_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_pop |-> !answer_empty);

  // Queues empty between passes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comp_start |-> sla_empty && state_empty && obs_empty && scratch_empty && answer_empty);

  // Units keep the fixed latencies
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid == est_valid_r[EST_GUAR_STAGE]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      guar_valid == est_valid_r[EST_WRITE_STAGE]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      guar_valid |-> guar_index == LOCAL_W'(est_index_r[EST_WRITE_STAGE]));

  // Slot only between pass accesses
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_go |-> freeze && !issue);

  // Slot access only after the sweep
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !slot_go && !issue);

  // Placed records counted at the end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish |-> (written_r == expected_r) && (written_r <= packer_records_used));

  // A deferred burst places nothing and no T-CONT gets more than its grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      packer_place_valid && packer_place_deferred |-> packer_place_units == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_pop |-> answer_head <= answer_side.grant);
`endif

endmodule
