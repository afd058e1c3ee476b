// Estimate pass forecast need

module cq_fc_need
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int READ_STAGE = 5,
    parameter int DBRU_STAGE = 21,
    parameter int GUAR_STAGE = 23,
    parameter int WRITE_STAGE = 25,
    localparam int INTERVAL_W = 3,
    localparam int BACKLOG_W = UNIT_W + 1,
    localparam int FIGURE_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pipeline hold and computation start
    input logic i_hold,
    input logic i_comp_start,

    // Read stage: the SLA entry consumed
    input logic                    i_consume,
    input logic                    i_active,
    input logic                    i_channel_valid,
    input logic [FC_CHANNEL_W-1:0] i_channel,

    // Calendar read, answered exactly FC_READ_LATENCY clock cycles later
    output logic                    o_rd_valid,
    output logic [FC_CHANNEL_W-1:0] o_rd_channel,
    input  logic                    i_rd_hit,
    input  logic [      UNIT_W-1:0] i_rd_units,

    // Forecast stage: the T-CONT's read, backlog and rate, and the answer at that rate
    input  logic                 i_fc_valid,
    input  logic                 i_fc_read,
    input  logic [BACKLOG_W-1:0] i_fc_backlog,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the 25G/50G variant has rates
    input  logic [  SHIFT_W-1:0] i_fc_rate_shift,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 o_fc_hit,
    output logic [   UNIT_W-1:0] o_fc_units,

    // Demand stage: the lane's figures and the fixed grant due, with the T-CONT present for the
    // assertions only
    input  logic                  i_dbru_valid,
    input  logic [    UNIT_W-1:0] i_dbru_hi,
    input  logic [    UNIT_W-1:0] i_dbru_assured_scaled,
    input  logic [    UNIT_W-1:0] i_dbru_fixed_size,
    input  logic [INTERVAL_W-1:0] i_dbru_fixed_countdown,
    output logic [    UNIT_W-1:0] o_dbru_lack,

    // Demand stage's second clock cycle: service in low power
    input logic i_sleep,

    // Allocator stage: the surplus need, and the lack for the check of the allocator's demand
    output logic [UNIT_W-1:0] o_guar_surplus,
    output logic [UNIT_W-1:0] o_guar_lack,

    // Write stage: the calendar hit, the backlog kept and hi
    input  logic              i_write,
    input  logic              i_write_active,
    output logic              o_write_hit,
    output logic [UNIT_W-1:0] o_write_backlog,
    output logic [UNIT_W-1:0] o_write_hi,

    // Dropped forecast units of the pass, held until the next computation
    output logic [FIGURE_W-1:0] o_dropped
);

  localparam int FC_STAGE = READ_STAGE + FC_READ_LATENCY + 1;
  localparam int FC_DEPTH = FC_READ_LATENCY + 1;
  localparam int FC_SUM_W = UNIT_W + 2;
  localparam logic [UNIT_W-1:0] UNIT_MAX = '1;

  // The need takes the two clock cycles of the report stage
  if (DBRU_LATENCY != 2 || GUAR_STAGE != DBRU_STAGE + DBRU_LATENCY || FC_STAGE >= DBRU_STAGE
      || WRITE_STAGE <= GUAR_STAGE)
  begin : g_fc_stage_check
    $error("cq_fc_need forecast stages do not fit beside the report stage");
  end

  // Calendar answer
  typedef struct packed {
    logic              hit;
    logic [UNIT_W-1:0] amount;
  } fc_answer_t;

  // Calendar answer queue
  logic [FC_READ_LATENCY-1:0] fc_land_r;
  fc_answer_t fc_head;
  logic fc_pop;
  logic fc_full;
  logic fc_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fill level is only checked through the full flag
  logic [$clog2(FC_DEPTH+1)-1:0] fc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Need, lack, keep and drop, from the calendar answer to the write stage
  logic fc_hit_r[FC_STAGE+1:WRITE_STAGE];
  logic [FC_SUM_W-1:0] fc_sum_r[FC_STAGE+1:DBRU_STAGE+1];
  logic [UNIT_W-1:0] fc_hi_r[DBRU_STAGE+1:WRITE_STAGE];
  logic [FC_SUM_W-1:0] fc_over_r;
  logic [UNIT_W-1:0] fc_lack_r[DBRU_STAGE+1:GUAR_STAGE];
  logic [UNIT_W-1:0] assured_scaled_r;
  logic [UNIT_W-1:0] fc_surplus_r;
  logic [UNIT_W-1:0] fc_keep_r[GUAR_STAGE:WRITE_STAGE];
  logic [FC_SUM_W-1:0] fc_drop_r[GUAR_STAGE:WRITE_STAGE];
  logic [FIGURE_W-1:0] fc_dropped_r;
  logic [UNIT_W-1:0] fc_amount;
  logic fc_hit;
  logic [FC_SUM_W-1:0] fc_sum;
  logic fc_capped;
  logic [UNIT_W-1:0] fc_need;
  logic [FC_SUM_W-1:0] fc_over;
  logic [UNIT_W-1:0] fc_fixed;
  logic [UNIT_W-1:0] fc_lack_hi;
  logic [UNIT_W-1:0] fc_lack_sum;
  logic [UNIT_W-1:0] fc_lack;
  logic [UNIT_W-1:0] fc_surplus_need;
  logic [UNIT_W-1:0] fc_need_held;
  logic [UNIT_W-1:0] fc_keep;
  logic [FC_SUM_W-1:0] fc_drop;

  // Read the calendar for an active T-CONT with a channel, in the consuming clock cycle
  assign o_rd_valid   = i_consume & i_active & i_channel_valid;
  assign o_rd_channel = i_channel;

  // Follow the calendar reads to their answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_land_r <= '0;
    end else begin
      fc_land_r <= {fc_land_r[FC_READ_LATENCY-2:0], o_rd_valid};
    end
  end

  cq_fifo #(
      .WIDTH($bits(fc_answer_t)),
      .DEPTH(FC_DEPTH)
  ) u_fc_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fc_land_r[FC_READ_LATENCY-1]),
      .i_data ({i_rd_hit, i_rd_units}),
      .o_full (fc_full),
      .i_pop  (fc_pop),
      .o_data (fc_head),
      .o_empty(fc_empty),
      .o_count(fc_count)
  );

  // Read a forecast at the T-CONT's rate, min(amount x 2^s, 65535) in the 25G/50G variant
  if (VARIANT == VARIANT_50G) begin : g_fc_rate
    logic [UNIT_W+2:0] fc_raised;

    assign fc_raised = (UNIT_W + 3)'(fc_head.amount) << i_fc_rate_shift;
    assign fc_amount = (fc_raised > (UNIT_W + 3)'(UNIT_MAX)) ? UNIT_MAX : fc_raised[UNIT_W-1:0];
  end else begin : g_fc_units
    assign fc_amount = fc_head.amount;
  end

  // Take the answer and add the backlog to its units
  assign fc_pop = i_fc_valid & i_fc_read & ~i_hold;
  assign fc_hit = i_fc_read & fc_head.hit;
  assign fc_sum = (fc_hit ? FC_SUM_W'(fc_amount) : '0) + FC_SUM_W'(i_fc_backlog);
  assign o_fc_hit = fc_hit;
  assign o_fc_units = fc_amount;

  // Cap the need at hi and find what the fixed grant leaves, beside the report stage's first
  // clock cycle, which takes the lack to the allocator
  assign fc_capped = fc_sum_r[DBRU_STAGE] > FC_SUM_W'(i_dbru_hi);
  assign fc_need = fc_capped ? i_dbru_hi : fc_sum_r[DBRU_STAGE][UNIT_W-1:0];
  assign fc_over = fc_capped ? fc_sum_r[DBRU_STAGE] - FC_SUM_W'(i_dbru_hi) : '0;
  assign fc_fixed = (i_dbru_fixed_size != '0) && (i_dbru_fixed_countdown == '0)
      ? i_dbru_fixed_size : '0;

  // Form the lack of hi and of the sum before the cap picks one, so the cap's compare does not
  // run ahead of the lack's compare and subtract
  assign fc_lack_hi = (i_dbru_hi > fc_fixed) ? i_dbru_hi - fc_fixed : '0;
  assign fc_lack_sum = (fc_sum_r[DBRU_STAGE] > FC_SUM_W'(fc_fixed))
      ? UNIT_W'(fc_sum_r[DBRU_STAGE] - FC_SUM_W'(fc_fixed)) : '0;
  assign fc_lack = fc_capped ? fc_lack_hi : fc_lack_sum;
  assign o_dbru_lack = fc_lack;

  // Keep the excess up to hi and find the surplus need, lack - min(As, lack), in the second
  // A sleeping ONU's forecast frame keeps the need N as its backlog and drops the whole excess.
  assign fc_surplus_need = (fc_lack_r[DBRU_STAGE+1] > assured_scaled_r)
      ? fc_lack_r[DBRU_STAGE+1] - assured_scaled_r : '0;
  assign fc_need_held = (fc_over_r != '0) ? fc_hi_r[DBRU_STAGE+1]
      : fc_sum_r[DBRU_STAGE+1][UNIT_W-1:0];
  assign fc_keep = i_sleep ? fc_need_held
      : (fc_over_r > FC_SUM_W'(fc_hi_r[DBRU_STAGE+1])) ? fc_hi_r[DBRU_STAGE+1]
      : fc_over_r[UNIT_W-1:0];
  assign fc_drop = i_sleep ? fc_over_r : (fc_over_r > FC_SUM_W'(fc_hi_r[DBRU_STAGE+1]))
      ? fc_over_r - FC_SUM_W'(fc_hi_r[DBRU_STAGE+1]) : '0;

  // Advance the need's stages
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      fc_hit_r[FC_STAGE+1] <= fc_hit;
      fc_sum_r[FC_STAGE+1] <= fc_sum;
      for (int stage = FC_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
        fc_hit_r[stage] <= fc_hit_r[stage-1];
      end
      for (int stage = FC_STAGE + 2; stage <= DBRU_STAGE + 1; stage++) begin
        fc_sum_r[stage] <= fc_sum_r[stage-1];
      end
      fc_hi_r[DBRU_STAGE+1] <= i_dbru_hi;
      for (int stage = DBRU_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
        fc_hi_r[stage] <= fc_hi_r[stage-1];
      end
      fc_over_r <= fc_over;
      fc_lack_r[DBRU_STAGE+1] <= fc_lack;
      fc_lack_r[GUAR_STAGE] <= fc_lack_r[DBRU_STAGE+1];
      assured_scaled_r <= i_dbru_assured_scaled;
      fc_surplus_r <= fc_surplus_need;
      fc_keep_r[GUAR_STAGE] <= fc_keep;
      fc_drop_r[GUAR_STAGE] <= fc_drop;
      for (int stage = GUAR_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
        fc_keep_r[stage] <= fc_keep_r[stage-1];
        fc_drop_r[stage] <= fc_drop_r[stage-1];
      end
    end
  end

  assign o_guar_surplus = fc_surplus_r;
  assign o_guar_lack = fc_lack_r[GUAR_STAGE];
  assign o_write_hit = fc_hit_r[WRITE_STAGE];
  assign o_write_backlog = fc_keep_r[WRITE_STAGE];
  assign o_write_hi = fc_hi_r[WRITE_STAGE];

  // Sum the dropped units of the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_dropped_r <= '0;
    end else if (i_comp_start) begin
      fc_dropped_r <= '0;
    end else if (i_write && i_write_active && fc_hit_r[WRITE_STAGE]) begin
      fc_dropped_r <= fc_dropped_r + FIGURE_W'(fc_drop_r[WRITE_STAGE]);
    end
  end

  assign o_dropped = fc_dropped_r;

`ifndef SYNTHESIS
  // Calendar answers land before their stage and never overflow the queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fc_land_r[FC_READ_LATENCY-1] |-> !fc_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fc_pop |-> !fc_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> fc_empty && fc_land_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> !i_hold);

  // The need and the excess add up to the units and backlog
  logic [FC_SUM_W-1:0] check_fc_sum;
  assign check_fc_sum = fc_sum_r[DBRU_STAGE];
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dbru_valid && fc_hit_r[DBRU_STAGE] |->
      FC_SUM_W'(fc_need) + fc_over == check_fc_sum && fc_lack <= fc_need);
`endif

endmodule
