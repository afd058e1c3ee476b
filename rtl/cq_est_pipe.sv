// Estimate pass pipeline

module cq_est_pipe
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    parameter int READ_STAGE = 5,
    parameter int DBRU_STAGE = 21,
    parameter int GUAR_STAGE = 23,
    parameter int WRITE_STAGE = 25,
    localparam int LIDX_W = $clog2(TCONTS_PER_PORT),
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int CHARGE_W = UNIT_W + 1,
    localparam int RECORDS_W = 2,
    localparam int FIGURE_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Computation, of which the PI, poll, report and cycle fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cq_request_t               i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      i_comp_start,
    input logic        [COUNT_W-1:0] i_budget,
    input logic        [ UNIT_W-1:0] i_grant_cap,

    // Issue and landed data
    input  logic                         i_hold,
    input  logic                         i_issue,
    input  logic       [     LIDX_W-1:0] i_issue_index,
    output logic                         o_consume,
    output logic       [     LIDX_W-1:0] o_consume_index,
    input  cq_sla_t                      i_sla,
    input  cq_state_t                    i_state,
    input  cq_obs_t                      i_obs,
    input  logic       [FRAME_CNT_W-1:0] i_obs_count,
    input  cq_report_t                   i_report,

    // Calendar read, answered exactly FC_READ_LATENCY clock cycles later
    output logic                    o_fc_rd_valid,
    output logic [FC_CHANNEL_W-1:0] o_fc_rd_channel,
    input  logic                    i_fc_rd_hit,
    input  logic [      UNIT_W-1:0] i_fc_rd_units,

    // ONU figures lookup, answered one clock cycle after an enabled lookup
    output logic                      o_charge_en,
    output logic         [OIDX_W-1:0] o_charge_onu,
    input  cq_onu_view_t              i_charge,

    // Write-back
    output logic                     o_wb,
    output logic        [LIDX_W-1:0] o_wb_index,
    output cq_state_t                o_state,
    output cq_scratch_t              o_scratch,

    // Takings, to the packer and the surplus allocator
    output logic                 o_take,
    output logic [   OIDX_W-1:0] o_take_onu,
    output logic [   UNIT_W-1:0] o_take_units,
    output logic [RECORDS_W-1:0] o_take_records,
    output logic [ CHARGE_W-1:0] o_take_charge,
    output logic                 o_take_fec,
    output logic [  SHIFT_W-1:0] o_take_shift,
    output logic                 o_take_ploam,

    // Figures of the pass, held until the next computation
    output logic                  o_refused_any,
    output logic [    LIDX_W-1:0] o_first_refused,
    output logic [   COUNT_W-1:0] o_records_taken,
    output logic [COST_SUM_W-1:0] o_weight_na,
    output logic [COST_SUM_W-1:0] o_weight_be,
    output logic [  FIGURE_W-1:0] o_dropped,
    output logic [  FIGURE_W-1:0] o_fc_dropped,

    // ONU woken by the pass
    output logic              o_wake,
    output logic [OIDX_W-1:0] o_wake_onu
);

  localparam int INTERVAL_W = 3;
  localparam int DROP_W = UNIT_W + 2;
  localparam int CHARGE_STAGE = READ_STAGE + 2;
  localparam int NEED_STAGE = GUAR_STAGE + 1;
  localparam int NEED_SUM_W = UNIT_W + 2;
  localparam logic [UNIT_W-1:0] UNIT_MAX = '1;
  localparam int FC_STAGE = READ_STAGE + FC_READ_LATENCY + 1;
  localparam int BACKLOG_W = UNIT_W + 1;
  localparam int RESCALE_STAGE = CHARGE_STAGE;

  if (WRITE_STAGE != GUAR_STAGE + GUAR_LATENCY || GUAR_STAGE != DBRU_STAGE + DBRU_LATENCY
      || DBRU_STAGE != READ_STAGE + PI_LATENCY || DBRU_LATENCY < 2)
  begin : g_stage_check
    $error("cq_est_pipe stages do not match the unit latencies");
  end

  // The rate and the backlog of the state are settled before the calendar answer is taken
  if (RESCALE_STAGE + 2 > FC_STAGE) begin : g_rescale_stage_check
    $error("cq_est_pipe rescales the state after the forecast stage");
  end

  // T-CONT figures carried past the PI lane
  typedef struct packed {
    logic                  active;
    logic                  reporting;
    logic [OIDX_W-1:0]     onu;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [UNIT_W-1:0]     fixed_size;
    logic [INTERVAL_W-1:0] fixed_interval;
    logic [UNIT_W-1:0]     nonassured;
    logic [WEIGHT_W-1:0]   weight;
    logic                  init;
    logic                  probe;
    logic                  known;
    logic                  fc_read;
    logic [BACKLOG_W-1:0]  fc_backlog;
    logic                  rate_freeze;
    cq_report_t            report;
    cq_state_t             state;
  } side_t;

  // ONU figures in force, from the lookup to the write stage
  typedef struct packed {
    logic                lowpower;
    logic                doze;
    logic                probe_frame;
    logic [CHARGE_W-1:0] open;
    logic [SHIFT_W-1:0]  shift;
    logic                fec;
    logic                ploam;
  } onu_figures_t;

  // Low-power service, probe, forecast service and wake, from the forecast stage
  typedef struct packed {
    logic lowpower;
    logic probe;
    logic forecast;
    logic wake;
  } power_t;

  // Report tracking and PI fields, from the demand stage to the write stage
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [AGE_W-1:0]       age;
    logic [OCCUPANCY_W-1:0] remaining;
    cq_pi_state_t           pi;
  } tracking_t;

  // Pipeline
  logic valid_r[1:WRITE_STAGE];
  logic [LIDX_W-1:0] index_r[1:WRITE_STAGE];
  side_t side_r[READ_STAGE+1:WRITE_STAGE];
  onu_figures_t charge_r[CHARGE_STAGE+1:WRITE_STAGE];
  onu_figures_t charge_figures;
  logic [INTEGRAL_W-1:0] integral_r[GUAR_STAGE+1:WRITE_STAGE];
  logic [UNIT_W-1:0] demand_r[GUAR_STAGE+1:WRITE_STAGE];
  logic [UNIT_W-1:0] need_r[GUAR_STAGE+1:WRITE_STAGE];
  tracking_t tracking_r[GUAR_STAGE+1:WRITE_STAGE];
  logic [UNIT_W-1:0] lo_r[DBRU_STAGE+1:GUAR_STAGE];
  logic evidence_r[READ_STAGE+1:FC_STAGE];
  logic [UNIT_W-1:0] residual_na_r;
  logic [UNIT_W-1:0] residual_be_r;
  logic hungry_na_r;
  logic hungry_be_r;

  // Service decisions and forecast need, from the calendar answer to the write stage
  power_t power_r[FC_STAGE+1:WRITE_STAGE];
  power_t power;
  logic calendar_hit;
  logic [UNIT_W-1:0] calendar_units;
  logic [UNIT_W-1:0] forecast_lack;
  logic [UNIT_W-1:0] forecast_surplus;
  logic forecast_hit;
  logic [UNIT_W-1:0] forecast_backlog;
  logic [UNIT_W-1:0] forecast_hi;
  logic [UNIT_W-1:0] alloc_demand;
  logic [UNIT_W-1:0] assured_grant;
  logic [UNIT_W-1:0] alloc_lack;
  side_t side;
  side_t rescaled;
  side_t backlogged;
  cq_state_t rescale_state;
  logic rescale_freeze;
  // The allocator inputs ride along to the write stage unused
  /* verilator lint_off UNUSEDSIGNAL */
  side_t last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic init;
  logic [OBS_W:0] gsum;
  logic [OBS_W:0] isum;
  logic [NEED_SUM_W-1:0] spare_r;
  logic [NEED_SUM_W-1:0] need_sum;
  logic [UNIT_W-1:0] need;
  logic [UNIT_W-1:0] residual_na;
  logic pi_hold;
  logic lowpower_hold;
  logic evidence;
  logic write_lp_last;
  logic write_lp_prior;
  logic write_lp_cycle;
  logic write_awake_cycle;
  logic write_lp_edge;

  // PI lane, demand stage and allocator results
  logic lane_valid;
  logic [INTEGRAL_W-1:0] lane_integral;
  logic [UNIT_W-1:0] lane_demand;
  cq_pi_state_t lane_pi;
  cq_pi_state_t read_pi;
  cq_pi_state_t stored_pi;
  logic [UNIT_W-1:0] lane_assured_scaled;
  logic [UNIT_W-1:0] lane_lo;
  logic [UNIT_W-1:0] lane_hi;
  logic dbru_valid;
  logic [UNIT_W-1:0] dbru_demand;
  logic [INTEGRAL_W-1:0] dbru_integral;
  tracking_t dbru_tracking;
  logic guar_valid;
  logic [LOCAL_W-1:0] guar_index;
  logic [INTERVAL_W-1:0] guar_countdown;
  logic [UNIT_W-1:0] guar_grant;
  logic [RECORDS_W-1:0] guar_records;
  logic guar_took;
  logic [UNIT_W-1:0] guar_carry;
  logic [UNIT_W-1:0] guar_last_grant;
  logic [POLL_W-1:0] guar_poll_countdown;
  logic [CARRY_AGE_W-1:0] guar_carry_age;
  logic [DROP_W-1:0] guar_dropped;
  // Local indices of a reduced build use the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LOCAL_W-1:0] first_refused;
  /* verilator lint_on UNUSEDSIGNAL */

  // Advance the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
        valid_r[stage] <= 1'b0;
      end
    end else if (!i_hold) begin
      valid_r[1] <= i_issue;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      index_r[1] <= i_issue_index;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        index_r[stage] <= index_r[stage-1];
      end
      side_r[READ_STAGE+1] <= side;
      for (int stage = READ_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
        side_r[stage] <= (stage == RESCALE_STAGE + 1) ? rescaled
            : (stage == RESCALE_STAGE + 2) ? backlogged : side_r[stage-1];
      end
      charge_r[CHARGE_STAGE+1] <= charge_figures;
      for (int stage = CHARGE_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
        charge_r[stage] <= charge_r[stage-1];
      end
      lo_r[DBRU_STAGE+1] <= lane_lo;
      for (int stage = DBRU_STAGE + 2; stage <= GUAR_STAGE; stage++) begin
        lo_r[stage] <= lo_r[stage-1];
      end
      evidence_r[READ_STAGE+1] <= evidence;
      for (int stage = READ_STAGE + 2; stage <= FC_STAGE; stage++) begin
        evidence_r[stage] <= evidence_r[stage-1];
      end
      spare_r <= NEED_SUM_W'(side_r[GUAR_STAGE-1].state.unserved) - NEED_SUM_W'(lo_r[GUAR_STAGE-1]);
      integral_r[GUAR_STAGE+1] <= dbru_integral;
      demand_r[GUAR_STAGE+1] <= dbru_demand;
      need_r[GUAR_STAGE+1] <= power_r[GUAR_STAGE].forecast ? forecast_surplus
          : power_r[GUAR_STAGE].lowpower ? '0 : need;
      tracking_r[GUAR_STAGE+1] <= dbru_tracking;
      for (int stage = GUAR_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
        integral_r[stage] <= integral_r[stage-1];
        demand_r[stage] <= demand_r[stage-1];
        need_r[stage] <= need_r[stage-1];
        tracking_r[stage] <= tracking_r[stage-1];
      end
      power_r[FC_STAGE+1] <= power;
      for (int stage = FC_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
        power_r[stage] <= power_r[stage-1];
      end
      residual_na_r <= residual_na;
      residual_be_r <= need_r[NEED_STAGE] - residual_na;
      hungry_na_r <= side_r[NEED_STAGE].active & (side_r[NEED_STAGE].weight != '0)
          & (residual_na != '0);
      hungry_be_r <= side_r[NEED_STAGE].active & (side_r[NEED_STAGE].weight != '0)
          & (need_r[NEED_STAGE] != residual_na);
    end
  end

  // Take the SLA entry, state and observation of one T-CONT
  assign o_consume = valid_r[READ_STAGE] & ~i_hold;
  assign o_consume_index = index_r[READ_STAGE];
  assign init = i_sla.active & ~i_state.valid;

  always_comb begin
    side.active = i_sla.active;
    side.reporting = i_sla.reporting;
    side.onu = OIDX_W'(i_sla.onu);
    side.alloc_id = i_sla.alloc_id;
    side.fixed_size = i_sla.fixed_size;
    side.fixed_interval = i_sla.fixed_interval;
    side.nonassured = i_sla.nonassured;
    side.weight = i_sla.weight;
    side.init = init;
    side.probe = i_sla.probe;
    side.known = i_sla.active & i_state.valid;
    side.report = i_report;
    side.state = i_state;
    if (init) begin
      side.state = '0;
    end

    side.fc_read = o_fc_rd_valid;
    side.fc_backlog = BACKLOG_W'(side.state.fc_backlog);
    side.rate_freeze = 1'b0;
  end

  // Rescale the state at its ONU's rate when the view arrives
  cq_rescale #(
      .VARIANT(VARIANT)
  ) u_rescale (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_r[RESCALE_STAGE] & ~i_hold),
      .i_active     (side_r[RESCALE_STAGE].active),
      .i_init       (side_r[RESCALE_STAGE].init),
      .i_opens_cycle(i_req.opens_cycle),
      .i_shift      (charge_figures.shift),
      .i_state      (side_r[RESCALE_STAGE].state),
      .o_state      (rescale_state),
      .o_freeze     (rescale_freeze)
  );

  // Carry the rescaled state and its freeze
  always_comb begin
    rescaled = side_r[RESCALE_STAGE];
    rescaled.state = rescale_state;
    rescaled.rate_freeze = rescale_freeze;
    rescaled.fc_backlog = BACKLOG_W'(rescale_state.fc_backlog);
  end

  // Add the last grant of a discarded list to the rescaled backlog, a stage after the rescale
  always_comb begin
    backlogged = side_r[RESCALE_STAGE+1];
    if (i_req.late && backlogged.state.fc_last) begin
      backlogged.fc_backlog = BACKLOG_W'(backlogged.state.fc_backlog)
          + BACKLOG_W'(backlogged.state.last_grant);
    end
  end

  // Form the forecast need from the calendar answer
  cq_fc_need #(
      .VARIANT    (VARIANT),
      .READ_STAGE (READ_STAGE),
      .DBRU_STAGE (DBRU_STAGE),
      .GUAR_STAGE (GUAR_STAGE),
      .WRITE_STAGE(WRITE_STAGE)
  ) u_fc_need (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_hold                (i_hold),
      .i_comp_start          (i_comp_start),
      .i_consume             (o_consume),
      .i_active              (i_sla.active),
      .i_channel_valid       (i_sla.channel_valid),
      .i_channel             (i_sla.channel),
      .o_rd_valid            (o_fc_rd_valid),
      .o_rd_channel          (o_fc_rd_channel),
      .i_rd_hit              (i_fc_rd_hit),
      .i_rd_units            (i_fc_rd_units),
      .i_fc_valid            (valid_r[FC_STAGE]),
      .i_fc_read             (side_r[FC_STAGE].fc_read),
      .i_fc_backlog          (side_r[FC_STAGE].fc_backlog),
      .i_fc_rate_shift       (side_r[FC_STAGE].state.rate_shift),
      .o_fc_hit              (calendar_hit),
      .o_fc_units            (calendar_units),
      .i_dbru_valid          (valid_r[DBRU_STAGE]),
      .i_dbru_hi             (lane_hi),
      .i_dbru_assured_scaled (lane_assured_scaled),
      .i_dbru_fixed_size     (side_r[DBRU_STAGE].fixed_size),
      .i_dbru_fixed_countdown(side_r[DBRU_STAGE].state.fixed_countdown),
      .o_dbru_lack           (forecast_lack),
      .i_sleep               (power_r[DBRU_STAGE+1].lowpower),
      .o_guar_surplus        (forecast_surplus),
      .o_guar_lack           (alloc_lack),
      .i_write               (o_wb),
      .i_write_active        (last.active),
      .o_write_hit           (forecast_hit),
      .o_write_backlog       (forecast_backlog),
      .o_write_hi            (forecast_hi),
      .o_dropped             (o_fc_dropped)
  );

  // Hold the PI update after a forecast frame or a low-power computation in this or the last DBA
  // cycle
  assign pi_hold = side.state.fc_cycle | side.state.fc_edge | lowpower_hold;

  // Look up the ONU's figures one stage after the read
  assign o_charge_en = ~i_hold;
  assign o_charge_onu = side_r[READ_STAGE+1].onu;

  // Find the ONU's charges and modes
  cq_est_charge #(
      .VARIANT(VARIANT)
  ) u_est_charge (
      .i_view       (i_charge),
      .o_open       (charge_figures.open),
      .o_shift      (charge_figures.shift),
      .o_fec        (charge_figures.fec),
      .o_ploam      (charge_figures.ploam),
      .o_lowpower   (charge_figures.lowpower),
      .o_doze       (charge_figures.doze),
      .o_probe_frame(charge_figures.probe_frame)
  );

  // Sum the closed observation
  always_comb begin
    gsum = '0;
    isum = '0;
    if (i_req.opens_cycle) begin
      gsum = (OBS_W + 1)'(i_obs.data_units) + (OBS_W + 1)'(i_obs.idle_units);
      isum = (OBS_W + 1)'(i_obs.idle_units);
    end
  end

  // Gather the PI fields of the state as read and of the rescaled state
  always_comb begin
    read_pi.epoch_mean = i_state.epoch_mean;
    read_pi.epoch_count = i_state.epoch_count;
    read_pi.low = i_state.low;
    read_pi.probe = i_state.probe;
    read_pi.caution = i_state.caution;
    read_pi.fresh = i_state.fresh;
    stored_pi.epoch_mean = side_r[DBRU_STAGE].state.epoch_mean;
    stored_pi.epoch_count = side_r[DBRU_STAGE].state.epoch_count;
    stored_pi.low = side_r[DBRU_STAGE].state.low;
    stored_pi.probe = side_r[DBRU_STAGE].state.probe;
    stored_pi.caution = side_r[DBRU_STAGE].state.caution;
    stored_pi.fresh = side_r[DBRU_STAGE].state.fresh;
  end

  cq_pi_lane #(
      .VARIANT(VARIANT)
  ) u_pi_lane (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (i_hold),
      .i_valid         (valid_r[READ_STAGE]),
      .i_init          (init),
      .i_update        (i_sla.active & i_req.opens_cycle),
      .i_freeze        (i_req.opens_cycle & (i_obs.invalid | pi_hold)),
      .i_shift         (charge_figures.shift),
      .i_gsum          (gsum),
      .i_isum          (isum),
      .i_count         (i_obs_count),
      .i_fixed_size    (i_sla.fixed_size),
      .i_fixed_interval(i_sla.fixed_interval),
      .i_assured       (i_sla.assured),
      .i_maximum       (i_sla.maximum),
      .i_scale         (i_req.assured_scale),
      .i_idle_setpoint (i_req.cfg.idle_setpoint),
      .i_kp            (i_req.cfg.kp),
      .i_ki            (i_req.cfg.ki),
      .i_integral      (i_state.integral),
      .i_demand        (i_state.demand),
      .i_pi            (read_pi),
      .o_valid         (lane_valid),
      .o_integral      (lane_integral),
      .o_demand        (lane_demand),
      .o_pi            (lane_pi),
      .o_assured_scaled(lane_assured_scaled),
      .o_lo            (lane_lo),
      .o_hi            (lane_hi)
  );

  cq_dbru_demand #(
      .VARIANT(VARIANT)
  ) u_dbru_demand (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stall           (i_hold),
      .i_valid           (lane_valid),
      .i_active          (side_r[DBRU_STAGE].active),
      .i_init            (side_r[DBRU_STAGE].init),
      .i_reporting       (side_r[DBRU_STAGE].reporting),
      .i_opens_cycle     (i_req.opens_cycle),
      .i_stale_limit     (i_req.cfg.stale_limit),
      .i_report_seq      (side_r[DBRU_STAGE].report.seq),
      .i_report_occupancy(side_r[DBRU_STAGE].report.occupancy),
      .i_dbru_seq        (side_r[DBRU_STAGE].state.dbru_seq),
      .i_dbru_age        (side_r[DBRU_STAGE].state.dbru_age),
      .i_remaining       (side_r[DBRU_STAGE].state.remaining),
      .i_shift           (side_r[DBRU_STAGE].state.rate_shift),
      .i_freeze          (side_r[DBRU_STAGE].rate_freeze),
      .i_stored_demand   (side_r[DBRU_STAGE].state.demand),
      .i_stored_integral (side_r[DBRU_STAGE].state.integral),
      .i_stored_pi       (stored_pi),
      .i_assured_scaled  (lane_assured_scaled),
      .i_lo              (lane_lo),
      .i_hi              (lane_hi),
      .i_demand          (lane_demand),
      .i_integral        (lane_integral),
      .i_pi              (lane_pi),
      .i_forecast        (power_r[DBRU_STAGE].forecast),
      .i_need            (forecast_lack),
      .o_valid           (dbru_valid),
      .o_demand          (dbru_demand),
      .o_alloc_demand    (alloc_demand),
      .o_assured_grant   (assured_grant),
      .o_integral        (dbru_integral),
      .o_pi              (dbru_tracking.pi),
      .o_dbru_seq        (dbru_tracking.seq),
      .o_dbru_age        (dbru_tracking.age),
      .o_remaining       (dbru_tracking.remaining)
  );

  cq_guar_alloc #(
      .VARIANT(VARIANT)
  ) u_guar_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (i_hold),
      .i_pass_start    (i_comp_start),
      .i_budget        (i_budget),
      .i_valid         (valid_r[GUAR_STAGE]),
      .i_index         (LOCAL_W'(index_r[GUAR_STAGE])),
      .i_active        (side_r[GUAR_STAGE].active),
      .i_fixed_size    (side_r[GUAR_STAGE].fixed_size),
      .i_fixed_interval(side_r[GUAR_STAGE].fixed_interval),
      .i_countdown     (side_r[GUAR_STAGE].state.fixed_countdown),
      .i_assured_grant (assured_grant),
      .i_demand        (alloc_demand),
      .i_forecast      (power_r[GUAR_STAGE].forecast),
      .i_carry         (side_r[GUAR_STAGE].state.carry),
      .i_grant_cap     (i_grant_cap),
      .i_poll_size     (i_req.cfg.poll_size),
      .i_poll_interval (i_req.cfg.poll_interval),
      .i_poll_countdown(side_r[GUAR_STAGE].state.poll_countdown),
      .i_carry_age     (side_r[GUAR_STAGE].state.carry_age),
      .i_lowpower      (power_r[GUAR_STAGE].lowpower),
      .i_probe         (power_r[GUAR_STAGE].probe),
      .i_probe_size    (i_req.cfg.probe_size),
      .o_valid         (guar_valid),
      .o_index         (guar_index),
      .o_countdown     (guar_countdown),
      .o_grant         (guar_grant),
      .o_records       (guar_records),
      .o_took          (guar_took),
      .o_carry         (guar_carry),
      .o_last_grant    (guar_last_grant),
      .o_poll_countdown(guar_poll_countdown),
      .o_carry_age     (guar_carry_age),
      .o_dropped       (guar_dropped),
      .o_refused_any   (o_refused_any),
      .o_first_refused (first_refused)
  );

  // Decide low-power service and wakes
  cq_power_gate u_power_gate (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_fc_valid         (valid_r[FC_STAGE]),
      .i_write_valid      (valid_r[WRITE_STAGE]),
      .i_opens_cycle      (i_req.opens_cycle),
      .i_wake_threshold   (i_req.cfg.wake_threshold),
      .i_read_known       (side.known),
      .i_read_lp_last     (side.state.lp_last),
      .i_read_lp_prior    (side.state.lp_prior),
      .i_read_lp_cycle    (side.state.lp_cycle),
      .i_read_awake_cycle (side.state.awake_cycle),
      .i_read_lp_edge     (side.state.lp_edge),
      .i_read_dbru_seq    (side.state.dbru_seq),
      .i_read_obs_invalid (i_obs.invalid),
      .i_read_obs_data    (i_obs.data_units),
      .i_read_report      (i_report),
      .o_read_hold        (lowpower_hold),
      .o_read_evidence    (evidence),
      .i_fc_known         (side_r[FC_STAGE].known),
      .i_fc_evidence      (evidence_r[FC_STAGE]),
      .i_fc_lowpower      (charge_r[FC_STAGE].lowpower),
      .i_fc_doze          (charge_r[FC_STAGE].doze),
      .i_fc_probe_frame   (charge_r[FC_STAGE].probe_frame),
      .i_fc_probe         (side_r[FC_STAGE].probe),
      .i_fc_hit           (calendar_hit),
      .i_fc_units         (calendar_units),
      .o_fc_lowpower      (power.lowpower),
      .o_fc_probe         (power.probe),
      .o_fc_forecast      (power.forecast),
      .o_fc_wake          (power.wake),
      .i_write_lowpower   (charge_r[WRITE_STAGE].lowpower),
      .i_write_lp_last    (last.state.lp_last),
      .i_write_lp_cycle   (last.state.lp_cycle),
      .i_write_awake_cycle(last.state.awake_cycle),
      .i_write_lp_edge    (last.state.lp_edge),
      .o_write_lp_last    (write_lp_last),
      .o_write_lp_prior   (write_lp_prior),
      .o_write_lp_cycle   (write_lp_cycle),
      .o_write_awake_cycle(write_awake_cycle),
      .o_write_lp_edge    (write_lp_edge)
  );

  // Surplus need, the demand above lo plus what went unserved
  // The unserved units less lo are formed a stage ahead (spare_r), so the demand, which arrives
  // from a register of the demand stage, passes one adder and a saturation only.
  assign need_sum = NEED_SUM_W'(dbru_demand) + spare_r;
  assign need = (dbru_demand <= lo_r[GUAR_STAGE]) ? side_r[GUAR_STAGE].state.unserved
      : (need_sum[UNIT_W] ? UNIT_MAX : need_sum[UNIT_W-1:0]);

  // Split the need into the non-assured and best-effort residuals
  assign residual_na = (side_r[NEED_STAGE].nonassured < need_r[NEED_STAGE])
      ? side_r[NEED_STAGE].nonassured : need_r[NEED_STAGE];

  // Write back state and scratch
  assign last = side_r[WRITE_STAGE];
  assign o_wb = valid_r[WRITE_STAGE] & ~i_hold;
  assign o_wb_index = index_r[WRITE_STAGE];

  always_comb begin
    o_state = last.state;
    o_state.valid = last.active;
    o_state.integral = integral_r[WRITE_STAGE];
    o_state.demand = demand_r[WRITE_STAGE];
    o_state.dbru_seq = tracking_r[WRITE_STAGE].seq;
    o_state.dbru_age = tracking_r[WRITE_STAGE].age;
    o_state.remaining = tracking_r[WRITE_STAGE].remaining;
    o_state.epoch_mean = tracking_r[WRITE_STAGE].pi.epoch_mean;
    o_state.epoch_count = tracking_r[WRITE_STAGE].pi.epoch_count;
    o_state.low = tracking_r[WRITE_STAGE].pi.low;
    o_state.probe = tracking_r[WRITE_STAGE].pi.probe;
    o_state.caution = tracking_r[WRITE_STAGE].pi.caution;
    o_state.fresh = tracking_r[WRITE_STAGE].pi.fresh;
    if (last.active) begin
      o_state.fixed_countdown = guar_countdown;
      o_state.carry = guar_carry;
      o_state.last_grant = guar_last_grant;
      o_state.poll_countdown = guar_poll_countdown;
      o_state.carry_age = guar_carry_age;
      if (i_req.opens_cycle) begin
        o_state.cycle_granted = '0;
      end

      // Move the forecast flags past the boundary, then record this frame
      if (i_req.opens_cycle) begin
        o_state.fc_edge  = last.state.fc_last;
        o_state.fc_cycle = 1'b0;
      end
      o_state.fc_last = forecast_hit;
      o_state.fc_cycle = o_state.fc_cycle | forecast_hit;
      o_state.fc_backlog = forecast_hit ? forecast_backlog : '0;

      // Move the low-power flags past the boundary, then record this computation
      o_state.lp_last = write_lp_last;
      o_state.lp_prior = write_lp_prior;
      o_state.lp_cycle = write_lp_cycle;
      o_state.awake_cycle = write_awake_cycle;
      o_state.lp_edge = write_lp_edge;
    end

    o_scratch = '0;
    o_scratch.forecast = last.active & power_r[WRITE_STAGE].forecast;
    o_scratch.probe = guar_took & power_r[WRITE_STAGE].probe;
    o_scratch.hi = forecast_hi;
    o_scratch.alloc_id = last.alloc_id;
    o_scratch.onu = ONU_W'(last.onu);
    o_scratch.dbru = last.reporting;
    o_scratch.active = last.active;
    o_scratch.hungry = hungry_na_r | hungry_be_r;
    o_scratch.weight = last.weight;
    o_scratch.charge = charge_r[WRITE_STAGE].open;
    o_scratch.shift = charge_r[WRITE_STAGE].shift;
    o_scratch.fec = charge_r[WRITE_STAGE].fec;
    o_scratch.ploam = charge_r[WRITE_STAGE].ploam;
    o_scratch.need = need_r[WRITE_STAGE];
    o_scratch.grant = guar_took ? guar_grant : '0;
    o_scratch.records = guar_took ? guar_records : '0;
    o_scratch.residual_na = residual_na_r;
    o_scratch.residual_be = residual_be_r;
    o_scratch.deficit_na = hungry_na_r ? last.state.deficit_na : '0;
    o_scratch.deficit_be = hungry_be_r ? last.state.deficit_be : '0;
  end

  // Report takings
  assign o_take = o_wb & guar_took;
  assign o_take_onu = last.onu;
  assign o_take_units = guar_grant;
  assign o_take_records = guar_records;
  assign o_take_charge = charge_r[WRITE_STAGE].open;
  assign o_take_fec = charge_r[WRITE_STAGE].fec;
  assign o_take_shift = charge_r[WRITE_STAGE].shift;
  assign o_take_ploam = charge_r[WRITE_STAGE].ploam;

  // Wake the T-CONT's ONU
  assign o_wake = o_wb & power_r[WRITE_STAGE].wake;
  assign o_wake_onu = last.onu;

  // Sum the figures of the pass
  cq_est_sums #(
      .VARIANT(VARIANT)
  ) u_est_sums (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_hold            (i_hold),
      .i_comp_start      (i_comp_start),
      .i_need_active     (side_r[NEED_STAGE].active),
      .i_need_weight     (side_r[NEED_STAGE].weight),
      .i_need_fec        (charge_r[NEED_STAGE].fec),
      .i_need            (need_r[NEED_STAGE]),
      .i_need_residual_na(residual_na),
      .i_write           (o_wb),
      .i_took            (guar_took),
      .i_records         (guar_records),
      .i_dropped         (guar_dropped),
      .o_records_taken   (o_records_taken),
      .o_weight_na       (o_weight_na),
      .o_weight_be       (o_weight_be),
      .o_dropped         (o_dropped)
  );

  assign o_first_refused = first_refused[LIDX_W-1:0];

`ifndef SYNTHESIS
  // Units keep the fixed latencies
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_valid == valid_r[DBRU_STAGE]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dbru_valid == valid_r[GUAR_STAGE]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) guar_valid == valid_r[WRITE_STAGE]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      guar_valid |-> guar_index == LOCAL_W'(index_r[WRITE_STAGE]));

  // Residuals split the need
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb |-> (NEED_SUM_W'(o_scratch.residual_na) + NEED_SUM_W'(o_scratch.residual_be))
      == NEED_SUM_W'(o_scratch.need));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb && !last.active |-> !o_scratch.hungry && o_scratch.records == '0);

  // In low power only a probe takes records, and no T-CONT is hungry
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb && power_r[WRITE_STAGE].lowpower && !power_r[WRITE_STAGE].probe |-> !guar_took);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb && power_r[WRITE_STAGE].lowpower |-> o_scratch.need == '0 && !o_scratch.hungry
      && o_state.carry == last.state.carry && o_state.carry_age == last.state.carry_age);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb && power_r[WRITE_STAGE].lowpower |-> charge_r[WRITE_STAGE].lowpower);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wake |-> charge_r[WRITE_STAGE].lowpower && last.active && !last.init);

  // The evidence is that of the T-CONT it rides with, by its report and its flags
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FC_STAGE] && evidence_r[FC_STAGE] |-> side_r[FC_STAGE].known
      && ((side_r[FC_STAGE].state.lp_last && side_r[FC_STAGE].state.lp_prior)
      || (i_req.opens_cycle && side_r[FC_STAGE].state.lp_edge
      && !side_r[FC_STAGE].state.awake_cycle)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FC_STAGE] && side_r[FC_STAGE].known && side_r[FC_STAGE].state.lp_last
      && side_r[FC_STAGE].state.lp_prior && (side_r[FC_STAGE].report.occupancy != '0)
      && (side_r[FC_STAGE].report.seq != side_r[FC_STAGE].state.dbru_seq)
      |-> evidence_r[FC_STAGE]);

  // The low-power flags follow the ONU's computations
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb && last.active |-> o_state.lp_last == charge_r[WRITE_STAGE].lowpower
      && o_state.lp_prior == last.state.lp_last);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb && last.active && !i_req.opens_cycle |-> o_state.lp_edge == last.state.lp_edge
      && (o_state.lp_cycle || !last.state.lp_cycle)
      && (o_state.awake_cycle || !last.state.awake_cycle));

  // The allocator takes the lack in a forecast frame, and the backlog stays within hi
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dbru_valid && power_r[GUAR_STAGE].forecast |-> alloc_demand == alloc_lack);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb && forecast_hit |-> o_state.fc_backlog <= forecast_hi);
`endif

endmodule
