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
    input  logic [     UNIT_W-1:0] i_assured_grant,
    input  logic [     UNIT_W-1:0] i_demand,
    input  logic                   i_forecast,
    input  logic [     UNIT_W-1:0] i_carry,
    input  logic [     UNIT_W-1:0] i_grant_cap,
    input  logic [     UNIT_W-1:0] i_poll_size,
    input  logic [     POLL_W-1:0] i_poll_interval,
    input  logic [     POLL_W-1:0] i_poll_countdown,
    input  logic [CARRY_AGE_W-1:0] i_carry_age,
    input  logic                   i_lowpower,
    input  logic                   i_probe,
    input  logic [     UNIT_W-1:0] i_probe_size,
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
  localparam logic [COUNT_W-1:0] RECORDS_ALL = COUNT_W'(RECORDS_PER_FRAME);

  // Records of a grant, one for each SPLIT units begun
  function automatic logic [RECORDS_W-1:0] records_of(input logic [TOTAL_W-1:0] amount);
    if (amount == '0) begin
      return RECORDS_W'(0);
    end else if (amount <= SPLIT) begin
      return RECORDS_W'(1);
    end else if (amount <= SPLIT_TWICE) begin
      return RECORDS_W'(2);
    end
    return RECORDS_W'(3);
  endfunction

  // Carry and drops of a total, for a grant that fits the budget and for one that does not
  typedef struct packed {
    logic [UNIT_W-1:0]  carry_fit;
    logic [UNIT_W-1:0]  carry_over;
    logic [TOTAL_W-1:0] dropped_fit;
    logic [TOTAL_W-1:0] dropped_over;
  } outcome_t;

  // A grant that fits carries the excess over the cap, one that does not carries the whole
  // total, each up to FRAME, and the units above FRAME are dropped
  function automatic outcome_t outcome_of(input logic [TOTAL_W-1:0] total,
                                          input logic [TOTAL_W-1:0] cap,
                                          input logic [TOTAL_W-1:0] cap_frame);
    outcome_t outcome;
    outcome.carry_fit = (total < cap) ? '0 : (total < cap_frame) ? UNIT_W'(total - cap)
        : FRAME[UNIT_W-1:0];
    outcome.carry_over = (total < FRAME) ? total[UNIT_W-1:0] : FRAME[UNIT_W-1:0];
    outcome.dropped_fit = (total > cap_frame) ? total - cap_frame : '0;
    outcome.dropped_over = (total > FRAME) ? total - FRAME : '0;
    return outcome;
  endfunction

  // First stage
  logic valid_r;
  logic [LOCAL_W-1:0] index_r;
  logic active_r;
  logic lowpower_r;
  logic probe_r;
  logic [INTERVAL_W-1:0] countdown_r;
  logic [INTERVAL_W-1:0] countdown_nxt;
  logic [TOTAL_W-1:0] sum_r;
  logic [UNIT_W-1:0] carry_in_r;
  logic [UNIT_W-1:0] grant_cap_r;
  logic [TOTAL_W-1:0] cap_frame;
  logic [TOTAL_W-1:0] cap_frame_r;
  logic [RECORDS_W-1:0] cap_records_r;
  logic poll_due_r;
  logic [UNIT_W-1:0] poll_size_r;
  logic poll_under_cap_r;
  logic [RECORDS_W-1:0] poll_records_r;
  outcome_t poll_outcome_r;
  logic [UNIT_W-1:0] fixed_grant;
  logic [UNIT_W-1:0] assured_grant;
  logic [TOTAL_W-1:0] total_sum;
  logic polling;
  logic poll_due;
  logic raise_due;
  logic [UNIT_W-1:0] raise_size;
  logic [POLL_W-1:0] poll_countdown_nxt;
  logic [POLL_W-1:0] poll_countdown_r;
  logic carry_expired;
  logic [UNIT_W-1:0] carry_kept;
  logic [CARRY_AGE_W-1:0] carry_age_nxt;
  logic [CARRY_AGE_W-1:0] carry_age_r;
  logic [UNIT_W-1:0] aged_dropped_r;

  // Second stage
  logic [TOTAL_W-1:0] cap_wide;
  logic raised;
  logic [TOTAL_W-1:0] total;
  logic under_cap;
  logic [RECORDS_W-1:0] sum_records;
  logic [RECORDS_W-1:0] due_records;
  logic [UNIT_W-1:0] grant;
  logic [RECORDS_W-1:0] records;
  outcome_t outcome;
  logic wants;
  logic fits;
  logic took;
  logic refused;

  // Record budget, free records and first refusal
  logic [COUNT_W-1:0] budget_r;
  logic [COUNT_W-1:0] budget_nxt;
  logic [COUNT_W-1:0] budget_left;
  logic [COUNT_W-1:0] free_r;
  logic [COUNT_W-1:0] free_nxt;
  logic [COUNT_W-1:0] free_left;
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
  logic out_fits_r;
  logic [UNIT_W-1:0] out_carry_fit_r;
  logic [UNIT_W-1:0] out_carry_over_r;
  logic [UNIT_W-1:0] out_last_grant_r;
  logic [POLL_W-1:0] out_poll_countdown_r;
  logic [CARRY_AGE_W-1:0] out_carry_age_r;
  logic [UNIT_W-1:0] out_aged_dropped_r;
  logic [TOTAL_W-1:0] out_dropped_fit_r;
  logic [TOTAL_W-1:0] out_dropped_over_r;

  // Fixed grant and countdown
  always_comb begin
    fixed_grant   = '0;
    countdown_nxt = '0;
    if (!i_active) begin
      countdown_nxt = i_countdown;
    end else if (i_fixed_size != '0) begin
      if (i_countdown == '0) begin
        fixed_grant   = i_lowpower ? '0 : i_fixed_size;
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

  // Raise the total to the probe size in place of a poll in low power
  assign raise_due = i_lowpower ? i_probe : poll_due;
  assign raise_size = i_lowpower ? i_probe_size : i_poll_size;

  // Drop a carry that has aged through a whole window, and keep it out of the total in low power
  assign carry_expired = i_active & ~i_lowpower & (i_carry_age == CARRY_AGE_LAST);
  assign carry_kept = (carry_expired | i_lowpower) ? '0 : i_carry;

  always_comb begin
    if (!i_active || i_lowpower) begin
      carry_age_nxt = i_carry_age;
    end else if (carry_expired || (i_carry == '0)) begin
      carry_age_nxt = '0;
    end else begin
      carry_age_nxt = i_carry_age + 1'b1;
    end
  end

  // Sum the guaranteed total, which a due poll or probe raises to its size in the second stage
  // The assured grant min(As, demand) arrives formed from the demand stage, and the raise size's
  // records and cap compare and the poll size's carry and drops are formed here beside the sum, so
  // that the sum's adder ends this clock cycle and the raise in the second stage only picks. A
  // probe's carry and drops are never used, because the carry passes through in low power.
  assign assured_grant = i_lowpower ? '0 : i_assured_grant;
  assign total_sum = TOTAL_W'(fixed_grant) + TOTAL_W'(assured_grant) + TOTAL_W'(carry_kept);
  assign cap_frame = TOTAL_W'(i_grant_cap) + FRAME;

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
      lowpower_r <= i_lowpower;
      probe_r <= i_lowpower & i_probe;
      countdown_r <= countdown_nxt;
      poll_countdown_r <= poll_countdown_nxt;
      sum_r <= total_sum;
      carry_in_r <= i_carry;
      grant_cap_r <= i_grant_cap;
      cap_frame_r <= cap_frame;
      cap_records_r <= records_of(TOTAL_W'(i_grant_cap));
      poll_due_r <= raise_due;
      poll_size_r <= raise_size;
      poll_under_cap_r <= raise_size < i_grant_cap;
      poll_records_r <= records_of(TOTAL_W'(raise_size));
      poll_outcome_r <= outcome_of(TOTAL_W'(i_poll_size), TOTAL_W'(i_grant_cap), cap_frame);
      carry_age_r <= carry_age_nxt;
      aged_dropped_r <= carry_expired ? i_carry : '0;
    end
  end

  // Raise the total to the poll or probe size when one is due
  assign cap_wide = TOTAL_W'(grant_cap_r);
  assign raised = poll_due_r & (sum_r < TOTAL_W'(poll_size_r));
  assign total = raised ? TOTAL_W'(poll_size_r) : sum_r;

  // Cap the grant and count its records
  // The total is the larger of the sum and a due poll's size, so it is below the cap when both
  // are, and its records are the larger of theirs. The compare reads registers only, so the chain
  // to the budget is one compare, the pick of the records and the budget compare.
  assign under_cap = (sum_r < cap_wide) & (~poll_due_r | poll_under_cap_r);
  assign sum_records = records_of(sum_r);
  assign due_records = poll_due_r ? poll_records_r : RECORDS_W'(0);
  assign grant = under_cap ? total[UNIT_W-1:0] : grant_cap_r;
  assign records = !under_cap ? cap_records_r
      : (due_records > sum_records) ? due_records : sum_records;

  // Find the carry and the drops of the sum, or take those of the poll size
  assign outcome = raised ? poll_outcome_r : outcome_of(sum_r, cap_wide, cap_frame_r);

  // Take records while the budget lasts, or for a probe while the frame's records last
  // The compares with one to three records and what each leaves are formed from the registers,
  // so the records only pick them. A probe lowers the budget to no less than 0.
  function automatic logic [COUNT_W-1:0] budget_after(
      input logic [COUNT_W-1:0] count, input logic [COUNT_W-1:0] taken, input logic probe);
    if (probe && count < taken) begin
      return '0;
    end
    return count - taken;
  endfunction

  always_comb begin
    case (records)
      RECORDS_W'(0): begin
        fits = 1'b1;
        budget_left = budget_r;
        free_left = free_r;
      end
      RECORDS_W'(1): begin
        fits = probe_r ? free_r >= COUNT_W'(1) : budget_r >= COUNT_W'(1);
        budget_left = budget_after(budget_r, COUNT_W'(1), probe_r);
        free_left = free_r - COUNT_W'(1);
      end
      RECORDS_W'(2): begin
        fits = probe_r ? free_r >= COUNT_W'(2) : budget_r >= COUNT_W'(2);
        budget_left = budget_after(budget_r, COUNT_W'(2), probe_r);
        free_left = free_r - COUNT_W'(2);
      end
      default: begin
        fits = probe_r ? free_r >= COUNT_W'(3) : budget_r >= COUNT_W'(3);
        budget_left = budget_after(budget_r, COUNT_W'(3), probe_r);
        free_left = free_r - COUNT_W'(3);
      end
    endcase
  end

  assign wants = valid_r & active_r & (records != '0);
  assign took = wants & fits;
  assign refused = wants & ~fits;

  always_comb begin
    budget_nxt = budget_r;
    free_nxt = free_r;
    refused_any_nxt = refused_any_r;
    first_refused_nxt = first_refused_r;
    if (!i_stall && took) begin
      budget_nxt = budget_left;
      free_nxt   = free_left;
    end
    if (!i_stall && refused && !refused_any_r) begin
      refused_any_nxt   = 1'b1;
      first_refused_nxt = index_r;
    end

    // A pass start wins over a T-CONT of the previous pass
    if (i_pass_start) begin
      budget_nxt = i_budget;
      free_nxt = RECORDS_ALL;
      refused_any_nxt = 1'b0;
      first_refused_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_r <= '0;
      free_r <= '0;
      refused_any_r <= 1'b0;
      first_refused_r <= '0;
    end else begin
      budget_r <= budget_nxt;
      free_r <= free_nxt;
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
      out_fits_r <= fits;
      if (!active_r) begin
        out_grant_r <= '0;
        out_records_r <= '0;
        out_last_grant_r <= '0;
      end else begin
        out_grant_r <= grant;
        out_records_r <= records;
        out_last_grant_r <= fits ? grant : '0;
      end

      // Pass the carry through, with nothing dropped, in low power
      if (!active_r || lowpower_r) begin
        out_carry_fit_r <= carry_in_r;
        out_carry_over_r <= carry_in_r;
        out_dropped_fit_r <= '0;
        out_dropped_over_r <= '0;
      end else begin
        out_carry_fit_r <= outcome.carry_fit;
        out_carry_over_r <= outcome.carry_over;
        out_dropped_fit_r <= outcome.dropped_fit;
        out_dropped_over_r <= outcome.dropped_over;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_index = out_index_r;
  assign o_countdown = out_countdown_r;
  assign o_grant = out_grant_r;
  assign o_records = out_records_r;
  assign o_took = out_took_r;

  // Pick the carry and the drops of the budget compare's outcome after the register
  // The carry and the drops for both outcomes are registered, because the budget compare ends
  // late in the second stage and their subtracts would otherwise follow it.
  assign o_carry = out_fits_r ? out_carry_fit_r : out_carry_over_r;
  assign o_last_grant = out_last_grant_r;
  assign o_poll_countdown = out_poll_countdown_r;
  assign o_carry_age = out_carry_age_r;

  // Add the aged carry after the register, off the cap's compare chain
  assign o_dropped = (out_fits_r ? out_dropped_fit_r : out_dropped_over_r)
      + TOTAL_W'(out_aged_dropped_r);
  assign o_refused_any = refused_any_r;
  assign o_first_refused = first_refused_r;

`ifndef SYNTHESIS
  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_stall, i_pass_start, i_valid}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_active, i_forecast, i_lowpower, i_probe}
  ));

  // A forecast frame served as such is never served in low power
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_active |-> !(i_lowpower && i_forecast));

  // Grant cap within three records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_active |-> TOTAL_W'(i_grant_cap) <= SPLIT_THRICE);

  // The assured grant stays within the demand
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_active |-> i_assured_grant <= i_demand);

  // The records picked are those of the grant, none for no grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && active_r |-> records == records_of(
      TOTAL_W'(grant)
  ));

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
      valid_r && active_r && (fits ? outcome.dropped_fit : outcome.dropped_over) != '0
      |-> (fits ? outcome.carry_fit : outcome.carry_over) == FRAME[UNIT_W-1:0]);

  // The carry and drops picked are those of the total
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && active_r && !lowpower_r |-> outcome == outcome_of(
      total, cap_wide, cap_frame_r
  ));

  // In low power only a probe takes records, from the frame's records left, and the carry waits
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && active_r && lowpower_r && !probe_r |-> records == '0 && !took);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && lowpower_r |-> sum_r == '0 && total == (probe_r ? TOTAL_W'(poll_size_r) : '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      took && probe_r |-> COUNT_W'(records) <= free_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_stall && i_valid && i_lowpower |=> carry_age_r == $past(
      i_carry_age
  ) && aged_dropped_r == '0);

  // The free records fall by every taking
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_pass_start && took && !i_stall |=> free_r == $past(
      free_r
  ) - COUNT_W'($past(
      records
  )));

  // An aged carry restarts its age
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && aged_dropped_r != '0 |-> carry_age_r == '0);
`endif

endmodule
