// Guaranteed allocator

module cq_guar_alloc
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    localparam int INTERVAL_W = 3,
    localparam int RECORDS_W = 2,
    localparam int TOTAL_W = UNIT_W + 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_stall,
    input  logic                   i_pass_start,
    input  logic [    COUNT_W-1:0] i_budget,
    input  logic                   i_valid,
    input  logic [    LOCAL_W-1:0] i_index,
    input  logic                   i_active,
    input  logic [     UNIT_W-1:0] i_fixed_size,
    input  logic [ INTERVAL_W-1:0] i_fixed_interval,
    input  logic [ INTERVAL_W-1:0] i_countdown,
    input  logic [     UNIT_W-1:0] i_assured_scaled,
    input  logic [     UNIT_W-1:0] i_demand,
    input  logic                   i_forecast,
    input  logic [     UNIT_W-1:0] i_carry,
    input  logic [     UNIT_W-1:0] i_grant_cap,
    input  logic [     UNIT_W-1:0] i_poll_size,
    input  logic [     POLL_W-1:0] i_poll_interval,
    input  logic [     POLL_W-1:0] i_poll_countdown,
    input  logic [CARRY_AGE_W-1:0] i_carry_age,
    output logic                   o_valid,
    output logic [    LOCAL_W-1:0] o_index,
    output logic [ INTERVAL_W-1:0] o_countdown,
    output logic [     UNIT_W-1:0] o_grant,
    output logic [  RECORDS_W-1:0] o_records,
    output logic                   o_took,
    output logic [     UNIT_W-1:0] o_carry,
    output logic [     UNIT_W-1:0] o_last_grant,
    output logic [     POLL_W-1:0] o_poll_countdown,
    output logic [CARRY_AGE_W-1:0] o_carry_age,
    output logic [    TOTAL_W-1:0] o_dropped,
    output logic                   o_refused_any,
    output logic [    LOCAL_W-1:0] o_first_refused
);

  localparam logic [TOTAL_W-1:0] SPLIT = TOTAL_W'(split_units(VARIANT));
  localparam logic [TOTAL_W-1:0] SPLIT_TWICE = TOTAL_W'(2 * split_units(VARIANT));
  localparam logic [TOTAL_W-1:0] SPLIT_THRICE = TOTAL_W'(3 * split_units(VARIANT));
  localparam logic [TOTAL_W-1:0] FRAME = TOTAL_W'(frame_units(VARIANT));
  localparam logic [CARRY_AGE_W-1:0] CARRY_AGE_LAST = CARRY_AGE_W'(CARRY_WINDOW - 1);

  // First stage
  logic valid_r;
  logic [LOCAL_W-1:0] index_r;
  logic active_r;
  logic [INTERVAL_W-1:0] countdown_r;
  logic [INTERVAL_W-1:0] countdown_nxt;
  logic [TOTAL_W-1:0] total_r;
  logic [TOTAL_W-1:0] total_nxt;
  logic [UNIT_W-1:0] carry_in_r;
  logic [UNIT_W-1:0] grant_cap_r;
  logic [UNIT_W-1:0] fixed_grant;
  logic [UNIT_W-1:0] assured_grant;
  logic [TOTAL_W-1:0] total_sum;
  logic polling;
  logic poll_due;
  logic [POLL_W-1:0] poll_countdown_nxt;
  logic [POLL_W-1:0] poll_countdown_r;
  logic carry_expired;
  logic [UNIT_W-1:0] carry_kept;
  logic [CARRY_AGE_W-1:0] carry_age_nxt;
  logic [CARRY_AGE_W-1:0] carry_age_r;
  logic [UNIT_W-1:0] aged_dropped_r;

  // Second stage
  logic [TOTAL_W-1:0] cap_wide;
  logic [UNIT_W-1:0] grant;
  logic [RECORDS_W-1:0] records;
  logic [TOTAL_W-1:0] excess;
  logic [UNIT_W-1:0] total_capped;
  logic [UNIT_W-1:0] excess_capped;
  logic [TOTAL_W-1:0] total_dropped;
  logic [TOTAL_W-1:0] excess_dropped;
  logic [TOTAL_W-1:0] capped_dropped;
  logic wants;
  logic fits;
  logic took;
  logic refused;

  // Record budget and first refusal
  logic [COUNT_W-1:0] budget_r;
  logic [COUNT_W-1:0] budget_nxt;
  logic refused_any_r;
  logic refused_any_nxt;
  logic [LOCAL_W-1:0] first_refused_r;
  logic [LOCAL_W-1:0] first_refused_nxt;

  // Outputs
  logic out_valid_r;
  logic [LOCAL_W-1:0] out_index_r;
  logic [INTERVAL_W-1:0] out_countdown_r;
  logic [UNIT_W-1:0] out_grant_r;
  logic [RECORDS_W-1:0] out_records_r;
  logic out_took_r;
  logic [UNIT_W-1:0] out_carry_r;
  logic [UNIT_W-1:0] out_last_grant_r;
  logic [POLL_W-1:0] out_poll_countdown_r;
  logic [CARRY_AGE_W-1:0] out_carry_age_r;
  logic [UNIT_W-1:0] out_aged_dropped_r;
  logic [TOTAL_W-1:0] out_dropped_r;

  // Fixed grant and countdown
  always_comb begin
    fixed_grant   = '0;
    countdown_nxt = '0;
    if (!i_active) begin
      countdown_nxt = i_countdown;
    end else if (i_fixed_size != '0) begin
      if (i_countdown == '0) begin
        fixed_grant   = i_fixed_size;
        countdown_nxt = i_fixed_interval;
      end else begin
        countdown_nxt = i_countdown - 1'b1;
      end
    end
  end

  // Count down to the next poll, never due in a forecast frame
  assign polling = (i_poll_size != '0) & (i_poll_interval != '0) & (i_demand < i_poll_size)
      & ~i_forecast;

  always_comb begin
    poll_due = 1'b0;
    poll_countdown_nxt = '0;
    if (!i_active) begin
      poll_countdown_nxt = i_poll_countdown;
    end else if (polling) begin
      if (i_poll_countdown == '0) begin
        poll_due = 1'b1;
        poll_countdown_nxt = i_poll_interval - 1'b1;
      end else begin
        poll_countdown_nxt = i_poll_countdown - 1'b1;
      end
    end
  end

  // Drop a carry that has aged through a whole window
  assign carry_expired = i_active & (i_carry_age == CARRY_AGE_LAST);
  assign carry_kept = carry_expired ? '0 : i_carry;

  always_comb begin
    if (!i_active) begin
      carry_age_nxt = i_carry_age;
    end else if (carry_expired || (i_carry == '0)) begin
      carry_age_nxt = '0;
    end else begin
      carry_age_nxt = i_carry_age + 1'b1;
    end
  end

  // Sum the guaranteed total, raised to the poll size when a poll is due
  assign assured_grant = (i_assured_scaled < i_demand) ? i_assured_scaled : i_demand;
  assign total_sum = TOTAL_W'(fixed_grant) + TOTAL_W'(assured_grant) + TOTAL_W'(carry_kept);
  assign total_nxt = (poll_due && (total_sum < TOTAL_W'(i_poll_size))) ? TOTAL_W'(i_poll_size)
      : total_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (!i_stall) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      index_r <= i_index;
      active_r <= i_active;
      countdown_r <= countdown_nxt;
      poll_countdown_r <= poll_countdown_nxt;
      total_r <= total_nxt;
      carry_in_r <= i_carry;
      grant_cap_r <= i_grant_cap;
      carry_age_r <= carry_age_nxt;
      aged_dropped_r <= carry_expired ? i_carry : '0;
    end
  end

  // Cap the grant and count its records
  assign cap_wide = TOTAL_W'(grant_cap_r);
  assign grant = (total_r < cap_wide) ? total_r[UNIT_W-1:0] : grant_cap_r;
  assign excess = (total_r < cap_wide) ? '0 : total_r - cap_wide;
  assign total_capped = (total_r < FRAME) ? total_r[UNIT_W-1:0] : FRAME[UNIT_W-1:0];
  assign excess_capped = (excess < FRAME) ? excess[UNIT_W-1:0] : FRAME[UNIT_W-1:0];

  // Units the carry cap drops
  assign total_dropped = (total_r > FRAME) ? total_r - FRAME : '0;
  assign excess_dropped = (excess > FRAME) ? excess - FRAME : '0;
  assign capped_dropped = fits ? excess_dropped : total_dropped;

  always_comb begin
    if (grant == '0) begin
      records = RECORDS_W'(0);
    end else if (TOTAL_W'(grant) <= SPLIT) begin
      records = RECORDS_W'(1);
    end else if (TOTAL_W'(grant) <= SPLIT_TWICE) begin
      records = RECORDS_W'(2);
    end else begin
      records = RECORDS_W'(3);
    end
  end

  // Take records while the budget lasts
  assign wants = valid_r & active_r & (grant != '0);
  assign fits = COUNT_W'(records) <= budget_r;
  assign took = wants & fits;
  assign refused = wants & ~fits;

  always_comb begin
    budget_nxt = budget_r;
    refused_any_nxt = refused_any_r;
    first_refused_nxt = first_refused_r;
    if (!i_stall && took) begin
      budget_nxt = budget_r - COUNT_W'(records);
    end
    if (!i_stall && refused && !refused_any_r) begin
      refused_any_nxt   = 1'b1;
      first_refused_nxt = index_r;
    end

    // A pass start wins over a T-CONT of the previous pass
    if (i_pass_start) begin
      budget_nxt = i_budget;
      refused_any_nxt = 1'b0;
      first_refused_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_r <= '0;
      refused_any_r <= 1'b0;
      first_refused_r <= '0;
    end else begin
      budget_r <= budget_nxt;
      refused_any_r <= refused_any_nxt;
      first_refused_r <= first_refused_nxt;
    end
  end

  // Register the results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (!i_stall) begin
      out_valid_r <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      out_index_r <= index_r;
      out_countdown_r <= countdown_r;
      out_poll_countdown_r <= poll_countdown_r;
      out_carry_age_r <= carry_age_r;
      out_aged_dropped_r <= aged_dropped_r;
      out_took_r <= took;
      if (!active_r) begin
        out_grant_r <= '0;
        out_records_r <= '0;
        out_carry_r <= carry_in_r;
        out_last_grant_r <= '0;
        out_dropped_r <= '0;
      end else begin
        out_grant_r <= grant;
        out_records_r <= records;
        out_carry_r <= fits ? excess_capped : total_capped;
        out_last_grant_r <= fits ? grant : '0;
        out_dropped_r <= capped_dropped;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_index = out_index_r;
  assign o_countdown = out_countdown_r;
  assign o_grant = out_grant_r;
  assign o_records = out_records_r;
  assign o_took = out_took_r;
  assign o_carry = out_carry_r;
  assign o_last_grant = out_last_grant_r;
  assign o_poll_countdown = out_poll_countdown_r;
  assign o_carry_age = out_carry_age_r;

  // Add the aged carry after the register, off the cap's compare chain
  assign o_dropped = out_dropped_r + TOTAL_W'(out_aged_dropped_r);
  assign o_refused_any = refused_any_r;
  assign o_first_refused = first_refused_r;

`ifndef SYNTHESIS
  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_stall, i_pass_start, i_valid}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_active, i_forecast}
  ));

  // Grant cap within three records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_active |-> TOTAL_W'(i_grant_cap) <= SPLIT_THRICE);

  // Budget only falls within a pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pass_start |=> budget_r <= $past(
      budget_r
  ));

  // Taken grants carry records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_took |-> o_records != '0 && o_last_grant == o_grant);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !o_took |-> o_last_grant == '0);

  // A forecast frame leaves no poll countdown
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_stall && i_valid && i_active && i_forecast |=> poll_countdown_r == '0);

  // Cap drops only past a full carry
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && active_r && capped_dropped != '0 |-> (fits ? excess_capped : total_capped)
      == FRAME[UNIT_W-1:0]);

  // An aged carry restarts its age
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && aged_dropped_r != '0 |-> carry_age_r == '0);
`endif

endmodule
