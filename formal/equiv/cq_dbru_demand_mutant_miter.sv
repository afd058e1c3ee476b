// Report demand mutant miter

module cq_dbru_demand_mutant_miter
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_stall,
    input logic                          i_valid,
    input logic                          i_active,
    input logic                          i_init,
    input logic                          i_reporting,
    input logic                          i_opens_cycle,
    input logic         [     AGE_W-1:0] i_stale_limit,
    input logic         [     SEQ_W-1:0] i_report_seq,
    input logic         [OCCUPANCY_W-1:0] i_report_occupancy,
    input logic         [     SEQ_W-1:0] i_dbru_seq,
    input logic         [     AGE_W-1:0] i_dbru_age,
    input logic         [OCCUPANCY_W-1:0] i_remaining,
    input logic         [   SHIFT_W-1:0] i_shift,
    input logic                          i_freeze,
    input logic         [    UNIT_W-1:0] i_stored_demand,
    input logic         [INTEGRAL_W-1:0] i_stored_integral,
    input cq_pi_state_t                  i_stored_pi,
    input logic         [    UNIT_W-1:0] i_assured_scaled,
    input logic         [    UNIT_W-1:0] i_lo,
    input logic         [    UNIT_W-1:0] i_hi,
    input logic         [    UNIT_W-1:0] i_demand,
    input logic         [INTEGRAL_W-1:0] i_integral,
    input cq_pi_state_t                  i_pi,
    input logic                          i_forecast,
    input logic         [    UNIT_W-1:0] i_need
);

  // Outputs of one copy
  typedef struct packed {
    logic                   valid;
    logic [UNIT_W-1:0]      demand;
    logic [UNIT_W-1:0]      alloc_demand;
    logic [UNIT_W-1:0]      assured_grant;
    logic [INTEGRAL_W-1:0]  integral;
    cq_pi_state_t           pi;
    logic [SEQ_W-1:0]       dbru_seq;
    logic [AGE_W-1:0]       dbru_age;
    logic [OCCUPANCY_W-1:0] remaining;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  // Drive both copies from the same inputs
  cq_dbru_demand #(
      .VARIANT(VARIANT)
  ) u_gold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stall           (i_stall),
      .i_valid           (i_valid),
      .i_active          (i_active),
      .i_init            (i_init),
      .i_reporting       (i_reporting),
      .i_opens_cycle     (i_opens_cycle),
      .i_stale_limit     (i_stale_limit),
      .i_report_seq      (i_report_seq),
      .i_report_occupancy(i_report_occupancy),
      .i_dbru_seq        (i_dbru_seq),
      .i_dbru_age        (i_dbru_age),
      .i_remaining       (i_remaining),
      .i_shift           (i_shift),
      .i_freeze          (i_freeze),
      .i_stored_demand   (i_stored_demand),
      .i_stored_integral (i_stored_integral),
      .i_stored_pi       (i_stored_pi),
      .i_assured_scaled  (i_assured_scaled),
      .i_lo              (i_lo),
      .i_hi              (i_hi),
      .i_demand          (i_demand),
      .i_integral        (i_integral),
      .i_pi              (i_pi),
      .i_forecast        (i_forecast),
      .i_need            (i_need),
      .o_valid           (gold.valid),
      .o_demand          (gold.demand),
      .o_alloc_demand    (gold.alloc_demand),
      .o_assured_grant   (gold.assured_grant),
      .o_integral        (gold.integral),
      .o_pi              (gold.pi),
      .o_dbru_seq        (gold.dbru_seq),
      .o_dbru_age        (gold.dbru_age),
      .o_remaining       (gold.remaining)
  );

  cq_dbru_demand_mutant #(
      .VARIANT(VARIANT)
  ) u_mutant (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stall           (i_stall),
      .i_valid           (i_valid),
      .i_active          (i_active),
      .i_init            (i_init),
      .i_reporting       (i_reporting),
      .i_opens_cycle     (i_opens_cycle),
      .i_stale_limit     (i_stale_limit),
      .i_report_seq      (i_report_seq),
      .i_report_occupancy(i_report_occupancy),
      .i_dbru_seq        (i_dbru_seq),
      .i_dbru_age        (i_dbru_age),
      .i_remaining       (i_remaining),
      .i_shift           (i_shift),
      .i_freeze          (i_freeze),
      .i_stored_demand   (i_stored_demand),
      .i_stored_integral (i_stored_integral),
      .i_stored_pi       (i_stored_pi),
      .i_assured_scaled  (i_assured_scaled),
      .i_lo              (i_lo),
      .i_hi              (i_hi),
      .i_demand          (i_demand),
      .i_integral        (i_integral),
      .i_pi              (i_pi),
      .i_forecast        (i_forecast),
      .i_need            (i_need),
      .o_valid           (mutant.valid),
      .o_demand          (mutant.demand),
      .o_alloc_demand    (mutant.alloc_demand),
      .o_assured_grant   (mutant.assured_grant),
      .o_integral        (mutant.integral),
      .o_pi              (mutant.pi),
      .o_dbru_seq        (mutant.dbru_seq),
      .o_dbru_age        (mutant.dbru_age),
      .o_remaining       (mutant.remaining)
  );

`ifdef FORMAL
  logic started_r = 1'b0;
  logic same;
  logic same_demand;
  logic same_results;

  // Note the first clock cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Compare every register of the copies but those that carry the held demand
  assign same = (u_mutant.valid_r == u_gold.valid_r)
      && (u_mutant.fresh_r == u_gold.fresh_r)
      && (u_mutant.seq_r == u_gold.seq_r)
      && (u_mutant.age_r == u_gold.age_r)
      && (u_mutant.remaining_r == u_gold.remaining_r)
      && (u_mutant.assured_scaled_r == u_gold.assured_scaled_r)
      && (u_mutant.lo_r == u_gold.lo_r)
      && (u_mutant.hi_r == u_gold.hi_r)
      && (u_mutant.lane_integral_r == u_gold.lane_integral_r)
      && (u_mutant.lane_pi_r == u_gold.lane_pi_r)
      && (u_mutant.forecast_r == u_gold.forecast_r)
      && (u_mutant.need_r == u_gold.need_r)
      && (u_mutant.out_valid_r == u_gold.out_valid_r)
      && (u_mutant.integral_r == u_gold.integral_r)
      && (u_mutant.pi_r == u_gold.pi_r)
      && (u_mutant.out_seq_r == u_gold.out_seq_r)
      && (u_mutant.out_age_r == u_gold.out_age_r)
      && (u_mutant.out_remaining_r == u_gold.out_remaining_r);
  assign same_demand = u_mutant.lane_demand_r == u_gold.lane_demand_r;
  assign same_results = (u_mutant.demand_r == u_gold.demand_r)
      && (u_mutant.alloc_demand_r == u_gold.alloc_demand_r)
      && (u_mutant.assured_grant_r == u_gold.assured_grant_r);

  // Start both copies in one state, the power-up state of every register being free
  // Reset may come at any time, and every input is free in every clock cycle but the bounds.
  always_comb begin
    if (!started_r) begin
      assume (same);
      assume (same_demand);
      assume (same_results);
    end
  end

  // Order the bounds of a valid T-CONT
  // The PI lane forms hi as max(maximum, lo) in its stage 4 and carries both unchanged to o_lo and
  // o_hi, which the estimate pass connects to i_lo and i_hi beside the lane's o_valid as i_valid.
  // The lane's payload is not reset, so the order is assumed only with valid.
  always_comb begin
    if (i_valid) begin
      assume (i_lo <= i_hi);
    end
  end

`ifndef FORMAL_NO_LEMMAS
  // Prove the lemmas that make the comparison inductive
  // The copies differ only where the held demand equals lo and lies above hi, so the demand of a
  // valid T-CONT agrees in both stages.
  always_comb begin
    assert (same);
    if (u_gold.valid_r) begin
      assert (same_demand);
    end
    if (u_gold.out_valid_r) begin
      assert (same_results);
    end
  end
`endif

  // Compare the demands whenever o_valid is high and every other output in every clock cycle
  // The estimate pass and the guaranteed allocator take the demands only with valid.
  always_comb begin
    assert (mutant.valid == gold.valid);
    assert (mutant.integral == gold.integral);
    assert (mutant.pi == gold.pi);
    assert (mutant.dbru_seq == gold.dbru_seq);
    assert (mutant.dbru_age == gold.dbru_age);
    assert (mutant.remaining == gold.remaining);
    if (gold.valid) begin
      assert (mutant.demand == gold.demand);
      assert (mutant.alloc_demand == gold.alloc_demand);
      assert (mutant.assured_grant == gold.assured_grant);
    end
  end
`endif

endmodule
