// Guaranteed allocator mutant miter

module cq_guar_alloc_mutant_miter
  import cq_pkg::*;
#(
    parameter  int VARIANT    = VARIANT_XGS,
    localparam int INTERVAL_W = 3,
    localparam int RECORDS_W  = 2,
    localparam int TOTAL_W    = UNIT_W + 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_stall,
    input logic                   i_pass_start,
    input logic [    COUNT_W-1:0] i_budget,
    input logic                   i_valid,
    input logic [    LOCAL_W-1:0] i_index,
    input logic                   i_active,
    input logic [     UNIT_W-1:0] i_fixed_size,
    input logic [ INTERVAL_W-1:0] i_fixed_interval,
    input logic [ INTERVAL_W-1:0] i_countdown,
    input logic [     UNIT_W-1:0] i_assured_grant,
    input logic [     UNIT_W-1:0] i_demand,
    input logic                   i_forecast,
    input logic [     UNIT_W-1:0] i_carry,
    input logic [     UNIT_W-1:0] i_grant_cap,
    input logic [     UNIT_W-1:0] i_poll_size,
    input logic [     POLL_W-1:0] i_poll_interval,
    input logic [     POLL_W-1:0] i_poll_countdown,
    input logic [CARRY_AGE_W-1:0] i_carry_age,
    input logic                   i_lowpower,
    input logic                   i_probe,
    input logic [     UNIT_W-1:0] i_probe_size
);

  localparam logic [TOTAL_W-1:0] SPLIT = TOTAL_W'(split_units(VARIANT));

  // Outputs of one copy
  typedef struct packed {
    logic                   valid;
    logic [LOCAL_W-1:0]     index;
    logic [INTERVAL_W-1:0]  countdown;
    logic [UNIT_W-1:0]      grant;
    logic [RECORDS_W-1:0]   records;
    logic                   took;
    logic [UNIT_W-1:0]      carry;
    logic [UNIT_W-1:0]      last_grant;
    logic [POLL_W-1:0]      poll_countdown;
    logic [CARRY_AGE_W-1:0] carry_age;
    logic [TOTAL_W-1:0]     dropped;
    logic                   refused_any;
    logic [LOCAL_W-1:0]     first_refused;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  // Drive both copies from the same inputs
  cq_guar_alloc #(
      .VARIANT(VARIANT)
  ) u_gold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (i_stall),
      .i_pass_start    (i_pass_start),
      .i_budget        (i_budget),
      .i_valid         (i_valid),
      .i_index         (i_index),
      .i_active        (i_active),
      .i_fixed_size    (i_fixed_size),
      .i_fixed_interval(i_fixed_interval),
      .i_countdown     (i_countdown),
      .i_assured_grant (i_assured_grant),
      .i_demand        (i_demand),
      .i_forecast      (i_forecast),
      .i_carry         (i_carry),
      .i_grant_cap     (i_grant_cap),
      .i_poll_size     (i_poll_size),
      .i_poll_interval (i_poll_interval),
      .i_poll_countdown(i_poll_countdown),
      .i_carry_age     (i_carry_age),
      .i_lowpower      (i_lowpower),
      .i_probe         (i_probe),
      .i_probe_size    (i_probe_size),
      .o_valid         (gold.valid),
      .o_index         (gold.index),
      .o_countdown     (gold.countdown),
      .o_grant         (gold.grant),
      .o_records       (gold.records),
      .o_took          (gold.took),
      .o_carry         (gold.carry),
      .o_last_grant    (gold.last_grant),
      .o_poll_countdown(gold.poll_countdown),
      .o_carry_age     (gold.carry_age),
      .o_dropped       (gold.dropped),
      .o_refused_any   (gold.refused_any),
      .o_first_refused (gold.first_refused)
  );

  cq_guar_alloc_mutant #(
      .VARIANT(VARIANT)
  ) u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (i_stall),
      .i_pass_start    (i_pass_start),
      .i_budget        (i_budget),
      .i_valid         (i_valid),
      .i_index         (i_index),
      .i_active        (i_active),
      .i_fixed_size    (i_fixed_size),
      .i_fixed_interval(i_fixed_interval),
      .i_countdown     (i_countdown),
      .i_assured_grant (i_assured_grant),
      .i_demand        (i_demand),
      .i_forecast      (i_forecast),
      .i_carry         (i_carry),
      .i_grant_cap     (i_grant_cap),
      .i_poll_size     (i_poll_size),
      .i_poll_interval (i_poll_interval),
      .i_poll_countdown(i_poll_countdown),
      .i_carry_age     (i_carry_age),
      .i_lowpower      (i_lowpower),
      .i_probe         (i_probe),
      .i_probe_size    (i_probe_size),
      .o_valid         (mutant.valid),
      .o_index         (mutant.index),
      .o_countdown     (mutant.countdown),
      .o_grant         (mutant.grant),
      .o_records       (mutant.records),
      .o_took          (mutant.took),
      .o_carry         (mutant.carry),
      .o_last_grant    (mutant.last_grant),
      .o_poll_countdown(mutant.poll_countdown),
      .o_carry_age     (mutant.carry_age),
      .o_dropped       (mutant.dropped),
      .o_refused_any   (mutant.refused_any),
      .o_first_refused (mutant.first_refused)
  );

`ifdef FORMAL
  logic started_r = 1'b0;
  logic loaded_r = 1'b0;
  logic same;

  // Records of an amount, one for each SPLIT units begun
  function automatic logic [RECORDS_W-1:0] records_for(input logic [UNIT_W-1:0] amount);
    if (amount == '0) begin
      return RECORDS_W'(0);
    end else if (TOTAL_W'(amount) <= SPLIT) begin
      return RECORDS_W'(1);
    end else if (TOTAL_W'(amount) <= 2 * SPLIT) begin
      return RECORDS_W'(2);
    end
    return RECORDS_W'(3);
  endfunction

  // Note the first clock cycle and the first load of the first stage, which is not reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_stall) begin
      loaded_r <= 1'b1;
    end
  end

  // Compare every register of the copies but the one the mutant changes
  assign same = (u_mutant.valid_r == u_gold.valid_r)
      && (u_mutant.index_r == u_gold.index_r)
      && (u_mutant.active_r == u_gold.active_r)
      && (u_mutant.lowpower_r == u_gold.lowpower_r)
      && (u_mutant.probe_r == u_gold.probe_r)
      && (u_mutant.countdown_r == u_gold.countdown_r)
      && (u_mutant.poll_countdown_r == u_gold.poll_countdown_r)
      && (u_mutant.sum_r == u_gold.sum_r)
      && (u_mutant.carry_in_r == u_gold.carry_in_r)
      && (u_mutant.grant_cap_r == u_gold.grant_cap_r)
      && (u_mutant.cap_frame_r == u_gold.cap_frame_r)
      && (u_mutant.cap_records_r == u_gold.cap_records_r)
      && (u_mutant.poll_due_r == u_gold.poll_due_r)
      && (u_mutant.poll_size_r == u_gold.poll_size_r)
      && (u_mutant.poll_records_r == u_gold.poll_records_r)
      && (u_mutant.poll_outcome_r == u_gold.poll_outcome_r)
      && (u_mutant.carry_age_r == u_gold.carry_age_r)
      && (u_mutant.aged_dropped_r == u_gold.aged_dropped_r)
      && (u_mutant.budget_r == u_gold.budget_r)
      && (u_mutant.free_r == u_gold.free_r)
      && (u_mutant.refused_any_r == u_gold.refused_any_r)
      && (u_mutant.first_refused_r == u_gold.first_refused_r)
      && (u_mutant.out_valid_r == u_gold.out_valid_r)
      && (u_mutant.out_index_r == u_gold.out_index_r)
      && (u_mutant.out_countdown_r == u_gold.out_countdown_r)
      && (u_mutant.out_grant_r == u_gold.out_grant_r)
      && (u_mutant.out_records_r == u_gold.out_records_r)
      && (u_mutant.out_took_r == u_gold.out_took_r)
      && (u_mutant.out_fits_r == u_gold.out_fits_r)
      && (u_mutant.out_carry_fit_r == u_gold.out_carry_fit_r)
      && (u_mutant.out_carry_over_r == u_gold.out_carry_over_r)
      && (u_mutant.out_last_grant_r == u_gold.out_last_grant_r)
      && (u_mutant.out_poll_countdown_r == u_gold.out_poll_countdown_r)
      && (u_mutant.out_carry_age_r == u_gold.out_carry_age_r)
      && (u_mutant.out_aged_dropped_r == u_gold.out_aged_dropped_r)
      && (u_mutant.out_dropped_fit_r == u_gold.out_dropped_fit_r)
      && (u_mutant.out_dropped_over_r == u_gold.out_dropped_over_r);

  // Start both copies in one state, the power-up state of every register being free, and reset
  // them together in the first clock cycle
  // Reset may come again at any time, and every other input is free in every clock cycle.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (same);
      assume (u_mutant.poll_under_cap_r == u_gold.poll_under_cap_r);
    end
  end

`ifndef FORMAL_NO_LEMMAS
  // Prove the lemmas that make the comparison inductive
  // The copies differ only in the cap compare of a raise, and only where the raise size is the
  // cap, which picks the cap on either branch.
  always_comb begin
    assert (same);
    if (!loaded_r) begin
      assert (u_mutant.poll_under_cap_r == u_gold.poll_under_cap_r);
    end else begin
      assert (u_gold.poll_under_cap_r == (u_gold.poll_size_r < u_gold.grant_cap_r));
      assert (u_mutant.poll_under_cap_r == (u_mutant.poll_size_r <= u_mutant.grant_cap_r));
      assert (u_gold.poll_records_r == records_for(u_gold.poll_size_r));
      assert (u_gold.cap_records_r == records_for(u_gold.grant_cap_r));
    end
  end
`endif

  // Compare every output in every clock cycle
  always_comb begin
    assert (mutant.valid == gold.valid);
    assert (mutant.index == gold.index);
    assert (mutant.countdown == gold.countdown);
    assert (mutant.grant == gold.grant);
    assert (mutant.records == gold.records);
    assert (mutant.took == gold.took);
    assert (mutant.carry == gold.carry);
    assert (mutant.last_grant == gold.last_grant);
    assert (mutant.poll_countdown == gold.poll_countdown);
    assert (mutant.carry_age == gold.carry_age);
    assert (mutant.dropped == gold.dropped);
    assert (mutant.refused_any == gold.refused_any);
    assert (mutant.first_refused == gold.first_refused);
  end
`endif

endmodule
