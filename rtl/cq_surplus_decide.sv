// Surplus decision stage

module cq_surplus_decide
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int GRANTED_W = UNIT_W + 1,
    localparam int COST_FIG_W = UNIT_W + 1,
    localparam int ROOM_W = 9
) (
    // Clock, reset and controls, for the assertions only
    input logic i_clk,
    input logic i_rst_n,
    input logic i_comp_start,
    input logic i_load,

    // Round figures, and the hold of the whole allocator
    input logic               i_later,
    input logic               i_hold,
    input logic [ UNIT_W-1:0] i_capacity,
    input logic [COUNT_W-1:0] i_free_records,

    // Flags of the T-CONT in stage 6 as it enters the decision stage
    input  logic              [       OIDX_W-1:0] i_onu_6,
    input  logic              [SURPLUS_SUM_W-1:0] i_granted_6,
    input  logic              [    GRANTED_W-1:0] i_check_granted,
    input  logic                                  i_check_holds,
    input  logic                                  i_check_spent,
    input  logic                                  i_check_shut,
    output cq_surplus_flags_t                     o_flags_7,

    // The T-CONT in the decision stage and its prepared charges
    input logic                               i_valid,
    input logic              [    OIDX_W-1:0] i_onu,
    input logic                               i_handled,
    input logic              [           1:0] i_records,
    input logic              [      UNIT_W:0] i_charge,
    input logic                               i_fec,
    input logic              [   SHIFT_W-1:0] i_shift,
    input logic              [    UNIT_W-1:0] i_want,
    input logic              [           1:0] i_extra,
    input logic              [    UNIT_W-1:0] i_keep,
    input cq_surplus_flags_t                  i_flags,
    input logic              [    ROOM_W-1:0] i_room,
    input logic              [COST_FIG_W-1:0] i_cost_want,
    input logic              [COST_FIG_W-1:0] i_cost_keep,
    input logic              [COST_FIG_W-1:0] i_cost_first,

    // Its charges recalculated from its ONU's committed total
    input logic [    ROOM_W-1:0] i_repair_room,
    input logic [COST_FIG_W-1:0] i_repair_cost_want,
    input logic [COST_FIG_W-1:0] i_repair_cost_keep,
    input logic [COST_FIG_W-1:0] i_repair_cost_first,

    // Clock cycles of the hold, and the steps of a fit
    input logic [       1:0] i_repair_count,
    input logic [       1:0] i_fit_count,
    input logic [UNIT_W-1:0] i_fit_excess,
    input logic [UNIT_W-1:0] i_fit_blocks,
    input logic [UNIT_W-1:0] i_fit_given,
    input logic [UNIT_W-1:0] i_fit_capacity,

    // Hold for a recalculation or a fit
    output logic o_hold,
    output logic o_need_repair,
    output logic o_need_fit,
    output logic o_fit_ready,

    // Decision
    output logic               o_live,
    output logic               o_takes,
    output logic               o_spent,
    output logic               o_shut,
    output logic [ UNIT_W-1:0] o_charge_due,
    output logic [ UNIT_W-1:0] o_given,
    output logic [ UNIT_W-1:0] o_capacity,
    output logic [COUNT_W-1:0] o_free_records,
    output logic [ UNIT_W-1:0] o_fit_excess,
    output logic [ UNIT_W-1:0] o_fit_blocks,
    output logic [ UNIT_W-1:0] o_fit_given,
    output logic [ UNIT_W-1:0] o_fit_capacity
);

  localparam int CHARGE_W = UNIT_W + 1;
  localparam int SPEC_W = SURPLUS_SUM_W;
  localparam int LIMIT_W = UNIT_W + 3;
  localparam int CALC_LATENCY = 2;
  localparam int REPAIR_LATENCY = CALC_LATENCY + 1;
  localparam int FIT_LATENCY = 3;

  // Codeword figures at rate shift 0
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);

  // Flags of the T-CONT entering the decision stage
  logic [SPEC_W-1:0] check_gap;
  logic decided_same;

  // Charges of the T-CONT in the decision stage
  logic [ROOM_W-1:0] fig_room;
  logic [COST_FIG_W-1:0] fig_cost_want;
  logic [COST_FIG_W-1:0] fig_cost_keep;
  logic [COST_FIG_W-1:0] fig_cost_first;
  logic repair_ready;
  logic fit_ready;

  // Decision
  logic [ROOM_W-1:0] block;
  logic [ROOM_W-1:0] parity;
  logic [LIMIT_W-1:0] capacity_wide;
  logic [CHARGE_W-1:0] charge_due;
  logic [1:0][ROOM_W-1:0] source_room;
  logic [1:0][COST_FIG_W-1:0] source_cost_want;
  logic [1:0][COST_FIG_W-1:0] source_cost_keep;
  logic [1:0][COST_FIG_W-1:0] source_cost_first;
  logic [1:0][LIMIT_W-1:0] source_limit_first;
  logic [1:0][LIMIT_W-1:0] source_limit_want;
  logic [1:0][LIMIT_W-1:0] source_limit_keep;
  logic [1:0][1:0][LIMIT_W-1:0] source_limit_room;
  logic [1:0] source_first_fits;
  logic [1:0] source_want_fits;
  logic [1:0] source_keep_fits;
  logic [1:0][1:0] source_within_room;
  logic [1:0][1:0] source_past_pad;
  logic [1:0][1:0] source_past_big;
  logic [LIMIT_W-1:0] limit_want;
  logic [LIMIT_W-1:0] limit_keep;
  logic [1:0][LIMIT_W-1:0] limit_room;
  logic [1:0][LIMIT_W-1:0] limit_trim;
  logic first_fits;
  logic want_fits;
  logic keep_fits;
  logic [1:0] within_room;
  logic [1:0] past_pad;
  logic [1:0] past_big;
  logic short_form;
  logic live;
  logic records_fit;
  logic takes;
  logic keeps;
  logic full;
  logic short;
  logic refused;
  logic spent;
  logic shut;
  logic need_repair;
  logic need_fit;
  logic [UNIT_W-1:0] short_given;
  logic [UNIT_W-1:0] short_capacity;
  logic [UNIT_W-1:0] given_now;
  logic [UNIT_W-1:0] capacity_nxt;
  logic [COUNT_W-1:0] free_nxt;

  // Fit of a large shortfall
  logic [LIMIT_W-1:0] fit_rest;

  // Take the ONU's flags and compare the predicted total with the committed one
  // The T-CONT in the decision stage reaches the one behind it through the forwarding here.
  assign decided_same = i_valid & (i_onu == i_onu_6);
  assign check_gap = i_granted_6 - SPEC_W'(i_check_granted);
  assign o_flags_7.holds = i_check_holds | (decided_same & takes);
  assign o_flags_7.spent = i_check_spent | (decided_same & spent);
  assign o_flags_7.shut = i_check_shut | (decided_same & shut);
  assign o_flags_7.stale = check_gap != (decided_same ? SPEC_W'(given_now) : '0);

  // Take the recalculated charges once they are through the calculator
  assign repair_ready = i_repair_count == 2'(REPAIR_LATENCY);
  assign fit_ready = i_fit_count == 2'(FIT_LATENCY);
  assign fig_room = repair_ready ? i_repair_room : i_room;
  assign fig_cost_want = repair_ready ? i_repair_cost_want : i_cost_want;
  assign fig_cost_keep = repair_ready ? i_repair_cost_keep : i_cost_keep;
  assign fig_cost_first = repair_ready ? i_repair_cost_first : i_cost_first;

  // Form the limits the capacity is compared with, from registers alone
  // A taking pays the ONU's charge and a fill of held records does not, so every limit comes in
  // both forms and the decision picks one after the compares, off the capacity's path.
  assign block = ROOM_W'(DATA_BASE) << i_shift;
  assign parity = ROOM_W'(PARITY_BASE) << i_shift;
  assign capacity_wide = LIMIT_W'(i_capacity);
  assign charge_due = i_flags.holds ? '0 : i_charge;
  assign limit_trim[0] = LIMIT_W'(parity);
  assign limit_trim[1] = LIMIT_W'(charge_due) + LIMIT_W'(parity);

  // Compare the capacity with every limit of both sets of charges at once
  // The prepared and the recalculated charges each get their own limits and compares, and the
  // recalculation's ready flag picks only the compare results, so its fan-out to every charge
  // bit stays off the path from the capacity to the decision.
  assign source_room = {i_repair_room, i_room};
  assign source_cost_want = {i_repair_cost_want, i_cost_want};
  assign source_cost_keep = {i_repair_cost_keep, i_cost_keep};
  assign source_cost_first = {i_repair_cost_first, i_cost_first};

  always_comb begin
    for (int source = 0; source < 2; source++) begin
      source_limit_first[source] = LIMIT_W'(charge_due) + LIMIT_W'(source_cost_first[source]);
      source_limit_want[source] = LIMIT_W'(charge_due) + LIMIT_W'(source_cost_want[source]);
      source_limit_keep[source] = LIMIT_W'(source_cost_keep[source]);
      source_limit_room[source][0] = LIMIT_W'(source_room[source]);
      source_limit_room[source][1] = LIMIT_W'(charge_due) + LIMIT_W'(source_room[source]);
      source_first_fits[source] = capacity_wide >= source_limit_first[source];
      source_want_fits[source] = capacity_wide >= source_limit_want[source];
      source_keep_fits[source] = capacity_wide >= source_limit_keep[source];
      for (int form = 0; form < 2; form++) begin
        source_within_room[source][form] = capacity_wide <= source_limit_room[source][form];
        source_past_pad[source][form] =
            capacity_wide > source_limit_room[source][form] + LIMIT_W'(parity);
        source_past_big[source][form] = capacity_wide >=
            source_limit_room[source][form] + LIMIT_W'(parity) + LIMIT_W'(block);
      end
    end
  end

  // Pick the charges in force
  assign limit_want = source_limit_want[repair_ready];
  assign limit_keep = source_limit_keep[repair_ready];
  assign limit_room = source_limit_room[repair_ready];
  assign first_fits = source_first_fits[repair_ready];
  assign want_fits = source_want_fits[repair_ready];
  assign keep_fits = source_keep_fits[repair_ready];
  assign within_room = source_within_room[repair_ready];
  assign past_pad = source_past_pad[repair_ready];
  assign past_big = source_past_big[repair_ready];

  // Decide one T-CONT against the remaining capacity and records
  // A T-CONT with records has its ONU holding records, so the fill of held records pays no
  // charge. An ONU that came short in this round stays short, because C never grows and the
  // next unit of the ONU costs more than the C left, so its later T-CONTs get nothing. An ONU
  // refused for its charge alone stays shut to T-CONTs without records.
  assign live = i_valid & i_handled & (i_want != '0) & ~i_flags.spent
      & ~(i_flags.shut & (i_records == '0));
  assign records_fit = COUNT_W'(i_extra) <= i_free_records;
  assign takes = live & ~i_later & records_fit & first_fits;
  assign keeps = live & ~takes & (i_later | (i_records != '0));
  assign full = takes ? want_fits : keep_fits;
  assign short = (takes | keeps) & ~full;
  assign refused = live & ~i_later & records_fit & ~takes;
  assign spent = short | (refused & i_flags.holds);
  assign shut = refused & ~i_flags.holds;
  assign short_form = takes;

  // Hold for a recalculation of a stale T-CONT, then for the fit of a large shortfall
  assign need_repair = live & i_fec & i_flags.stale & ~repair_ready;
  assign need_fit = short & i_fec & past_big[short_form];
  assign o_hold = need_repair | (need_fit & ~fit_ready);

  // Give what a shortfall affords below one more codeword
  always_comb begin
    short_given = UNIT_W'(capacity_wide - LIMIT_W'(short_form ? charge_due : '0));
    short_capacity = '0;
    if (i_fec && past_pad[short_form]) begin
      short_given = UNIT_W'(capacity_wide - limit_trim[short_form]);
    end else if (i_fec && !within_room[short_form]) begin
      short_given = UNIT_W'(fig_room);
      short_capacity = UNIT_W'(capacity_wide - limit_room[short_form]);
    end
    if (need_fit) begin
      short_given = i_fit_given;
      short_capacity = i_fit_capacity;
    end
  end

  always_comb begin
    given_now = '0;
    capacity_nxt = i_capacity;
    free_nxt = i_free_records;
    if (full && takes) begin
      given_now = i_want;
      capacity_nxt = UNIT_W'(capacity_wide - limit_want);
    end else if (full && keeps) begin
      given_now = i_keep;
      capacity_nxt = UNIT_W'(capacity_wide - limit_keep);
    end else if (short) begin
      given_now = short_given;
      capacity_nxt = short_capacity;
    end
    if (takes) begin
      free_nxt = i_free_records - COUNT_W'(i_extra);
    end
  end

  // Fit the data of a large shortfall, FIT(L(d) + A) - d, beyond the open codeword
  assign o_fit_excess = UNIT_W'(capacity_wide - limit_room[short_form]);

  cq_codeword_div #(
      .DIVISOR(DATA_BASE + PARITY_BASE),
      .IN_W   (UNIT_W)
  ) u_fit_div (
      .i_value   (i_fit_excess),
      .i_shift   (i_shift),
      .o_quotient(o_fit_blocks)
  );

  assign fit_rest = LIMIT_W'(i_fit_excess)
      - ((LIMIT_W'(i_fit_blocks) * LIMIT_W'(DATA_BASE + PARITY_BASE)) << i_shift);
  assign o_fit_given = UNIT_W'(LIMIT_W'(fig_room)
      + ((LIMIT_W'(i_fit_blocks) * LIMIT_W'(DATA_BASE)) << i_shift)
      + ((fit_rest > LIMIT_W'(parity)) ? fit_rest - LIMIT_W'(parity) : '0));
  assign o_fit_capacity = (fit_rest > LIMIT_W'(parity)) ? '0 : UNIT_W'(fit_rest);

  assign o_need_repair = need_repair;
  assign o_need_fit = need_fit;
  assign o_fit_ready = fit_ready;
  assign o_live = live;
  assign o_takes = takes;
  assign o_spent = spent;
  assign o_shut = shut;
  assign o_charge_due = UNIT_W'(charge_due);
  assign o_given = given_now;
  assign o_capacity = capacity_nxt;
  assign o_free_records = free_nxt;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes |-> COUNT_W'(i_extra) <= i_free_records);

  // A taking pays its charge and its cost from C and never leaves C below 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes && full |-> capacity_wide >= limit_want);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes && !i_hold |-> capacity_wide >= LIMIT_W'(charge_due) + LIMIT_W'(capacity_nxt));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !need_fit |-> capacity_wide >= LIMIT_W'(short_form ? charge_due : '0)
      + LIMIT_W'(short_given) + LIMIT_W'(short_capacity));

  // Nothing exceeds the want, a shortfall gives less than its target
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_hold |-> given_now <= i_want);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !i_hold |-> given_now < (takes ? i_want : i_keep));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_hold |-> i_capacity - capacity_nxt >= given_now);

  // Without FEC the charge of a unit is the unit, and a shortfall leaves no capacity
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_fec |-> fig_cost_want == COST_FIG_W'(i_want)
      && fig_cost_keep == COST_FIG_W'(i_keep) && fig_cost_first == COST_FIG_W'(1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) short && !i_fec |-> capacity_nxt == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> i_fec);

  // A large shortfall comes once: after any shortfall the capacity is below one codeword
  logic fitted_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      fitted_r <= 1'b0;
    end else if (need_fit && !i_hold) begin
      fitted_r <= 1'b1;
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !i_hold && i_fec |-> capacity_nxt <= UNIT_W'(parity));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) need_fit |-> !fitted_r);

  // The holds of a computation stay within their bound
  localparam int HOLD_BOUND = 111;
  int hold_count_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      hold_count_r <= 0;
    end else if (o_hold) begin
      hold_count_r <= hold_count_r + 1;
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_count_r <= HOLD_BOUND);

  // Each hold ends within the calculator's latency
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold |-> ##[1:REPAIR_LATENCY+FIT_LATENCY] !o_hold);

  // A later round takes nothing new, it gives only inside the records held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_later |-> !takes);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_hold, i_load, o_hold}));
`endif

endmodule
