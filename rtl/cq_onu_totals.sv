// ONU data totals and flags

module cq_onu_totals
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int CHARGE_W = UNIT_W + 1,
    localparam int GRANTED_W = UNIT_W + 1,
    localparam int COST_FIG_W = UNIT_W + 1,
    localparam int ROOM_W = 9,
    localparam int START_W = 4,
    localparam int FIGURE_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Computation and round starts
    input logic i_comp_start,
    input logic i_round_start,

    // Estimate-pass takings
    input  logic                i_mark_valid,
    input  logic [  OIDX_W-1:0] i_mark_onu,
    input  logic [  UNIT_W-1:0] i_mark_units,
    input  logic [CHARGE_W-1:0] i_mark_charge,
    input  logic                i_mark_fec,
    input  logic [ SHIFT_W-1:0] i_mark_shift,
    input  logic                i_mark_ploam,
    output logic [FIGURE_W-1:0] o_charges,

    // Reads
    input  logic [   OIDX_W-1:0] i_spec_onu,
    output logic [GRANTED_W-1:0] o_spec_granted,
    input  logic [   OIDX_W-1:0] i_check_onu,
    output logic [GRANTED_W-1:0] o_check_granted,
    output logic                 o_check_holds,
    output logic                 o_check_spent,
    output logic                 o_check_shut,

    // Decisions of the surplus rounds
    input logic               i_decide,
    input logic [ OIDX_W-1:0] i_decide_onu,
    input logic [GRANTED_W:0] i_decide_total,
    input logic [ UNIT_W-1:0] i_decide_given,
    input logic               i_decide_take,
    input logic               i_decide_spent,
    input logic               i_decide_shut,

    // Recalculation of the charges of the T-CONT in the decision stage, from its ONU's committed
    // total and the grant decided last that the total is still to take, three clock cycles later;
    // in a round they are zero in every clock cycle after one without i_repair_due
    input  logic                      i_repair_due,
    input  logic [     GRANTED_W-1:0] i_repair_committed,
    input  logic [        UNIT_W-1:0] i_repair_forward,
    input  logic [SURPLUS_BASE_W-1:0] i_repair_base,
    input  logic [        UNIT_W-1:0] i_repair_want,
    input  logic [        UNIT_W-1:0] i_repair_keep,
    input  logic                      i_repair_fec,
    input  logic [       SHIFT_W-1:0] i_repair_shift,
    output logic [        ROOM_W-1:0] o_repair_room,
    output logic [          ROOM_W:0] o_repair_room_pad,
    output logic [          ROOM_W:0] o_repair_room_big,
    output logic [    COST_FIG_W-1:0] o_repair_cost_want,
    output logic [    COST_FIG_W-1:0] o_repair_cost_keep,
    output logic [    COST_FIG_W-1:0] o_repair_cost_first
);

  localparam int TOP_W = UNIT_W + 2;
  localparam int SUM_W = TOP_W + 1;
  localparam logic [GRANTED_W-1:0] GRANTED_MAX = '1;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PLOAM_BASE = ploamu_at(VARIANT, 0);

  // Data granted to each ONU in this computation, PLOAMu excluded, and its flags
  logic [GRANTED_W-1:0] granted_r[ONUS_PER_PORT];
  logic [ONUS_PER_PORT-1:0] holds_r;
  logic [ONUS_PER_PORT-1:0] spent_r;
  logic [ONUS_PER_PORT-1:0] shut_r;

  // Estimate-pass charges
  logic [GRANTED_W-1:0] mark_granted;
  logic [GRANTED_W:0] mark_sum;
  logic [START_W-1:0] mark_start;
  logic [TOP_W-1:0] mark_top;
  logic [2:0] mark_valid_r;
  logic [CHARGE_W-1:0] open_r;
  logic [FIGURE_W-1:0] charges_r;
  logic [FIGURE_W-1:0] pending;
  logic [GRANTED_W+1:0] decide_sum;
  logic [TOP_W-1:0] mark_base;
  logic [TOP_W-1:0] mark_half;
  logic [TOP_W-1:0] mark_carry;
  logic [TOP_W-1:0] mark_want;
  logic [SHIFT_W-1:0] mark_scale;

  // Shared calculator operands
  logic [SUM_W-1:0] repair_sum;
  logic [TOP_W-1:0] repair_data;
  logic [TOP_W-1:0] repair_want;
  logic [TOP_W-1:0] repair_keep;
  logic [SHIFT_W-1:0] repair_scale;
  logic [TOP_W-1:0] calc_top_data_r;
  logic [TOP_W-1:0] calc_scaled_data_r;
  logic [TOP_W-1:0] calc_scaled_want_r;
  logic [TOP_W-1:0] calc_scaled_keep_r;
  logic [UNIT_W-1:0] calc_want_r;
  logic [UNIT_W-1:0] calc_keep_r;
  logic calc_fec_r;
  logic [SHIFT_W-1:0] calc_shift_r;

  // Saturate a codeword sum to the calculator's width
  function automatic logic [TOP_W-1:0] top_sat(input logic [SUM_W-1:0] sum);
    return (sum > SUM_W'({TOP_W{1'b1}})) ? '1 : TOP_W'(sum);
  endfunction

  // Read the totals
  assign o_spec_granted = granted_r[i_spec_onu];
  assign o_check_granted = granted_r[i_check_onu];
  assign o_check_holds = holds_r[i_check_onu];
  assign o_check_spent = spent_r[i_check_onu];
  assign o_check_shut = shut_r[i_check_onu];

  // Grow the totals, saturating, by estimate-pass takings and round decisions
  // A total at its largest value already costs more than a frame, so the capacity is 0 then. A
  // taking's sum takes a parallel-prefix carry, as it follows the read of one total among all; a
  // decision comes with the total its ONU holds before it, so its write reads nothing.
  assign mark_granted = granted_r[i_mark_onu];
  assign mark_sum = (GRANTED_W + 1)'(prefix_sum(
      PREFIX_W'(mark_granted), PREFIX_W'(i_mark_units), 1'b0
  ));
  assign decide_sum = (GRANTED_W + 2)'(prefix_sum(
      PREFIX_W'(i_decide_total), PREFIX_W'(i_decide_given), 1'b0
  ));

  always_ff @(posedge i_clk) begin
    if (i_comp_start) begin
      for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
        granted_r[onu] <= '0;
      end
    end else if (i_mark_valid) begin
      granted_r[i_mark_onu] <= mark_sum[GRANTED_W] ? GRANTED_MAX : mark_sum[GRANTED_W-1:0];
    end else if (i_decide) begin
      granted_r[i_decide_onu] <= (decide_sum[GRANTED_W+1:GRANTED_W] != '0) ? GRANTED_MAX
          : decide_sum[GRANTED_W-1:0];
    end
  end

  // Mark ONUs that hold records, ONUs that can take nothing more in the round, and ONUs that
  // cannot open a burst in the round
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holds_r <= '0;
      spent_r <= '0;
      shut_r  <= '0;
    end else if (i_comp_start) begin
      holds_r <= '0;
      spent_r <= '0;
      shut_r  <= '0;
    end else begin
      if (i_round_start) begin
        spent_r <= '0;
        shut_r  <= '0;
      end
      if (i_mark_valid) begin
        holds_r[i_mark_onu] <= 1'b1;
      end
      if (i_decide && i_decide_take) begin
        holds_r[i_decide_onu] <= 1'b1;
      end
      if (i_decide && i_decide_spent) begin
        spent_r[i_decide_onu] <= 1'b1;
      end
      if (i_decide && i_decide_shut) begin
        shut_r[i_decide_onu] <= 1'b1;
      end
    end
  end

  // Register the calculator's operands: a taking's totals in the estimate pass, its burst
  // starting with the PLOAMu, else those of the T-CONT in the decision stage for a
  // recalculation, each also shifted right by the rate shift for the calculator's quotients
  // The recalculation's total is the committed one with the grant decided last that is still on
  // its way in, and its base the burst's start data plus the codeword data less one; a total
  // past 2^17 already costs more than a frame, so its sums saturate.
  assign mark_start = i_mark_ploam ? START_W'(PLOAM_BASE) << i_mark_shift : '0;
  assign mark_base = TOP_W'(mark_start) + (TOP_W'(DATA_BASE) << i_mark_shift) - 1'b1;
  assign mark_top = TOP_W'(prefix_sum(PREFIX_W'(mark_granted), PREFIX_W'(mark_base), 1'b0));
  assign mark_half = TOP_W'(mark_granted) ^ TOP_W'(i_mark_units) ^ mark_base;
  assign mark_carry = {
    (TOP_W - 1)'((TOP_W'(mark_granted) & TOP_W'(i_mark_units))
      | (TOP_W'(mark_granted) & mark_base) | (TOP_W'(i_mark_units) & mark_base)),
    1'b0
  };
  assign mark_want = TOP_W'(prefix_sum(PREFIX_W'(mark_half), PREFIX_W'(mark_carry), 1'b0));
  assign mark_scale = (VARIANT == VARIANT_50G) ? i_mark_shift : '0;
  assign repair_sum = SUM_W'(i_repair_committed) + SUM_W'(i_repair_forward) + SUM_W'(i_repair_base);
  assign repair_data = top_sat(repair_sum);
  assign repair_want = top_sat(
      SUM_W'(i_repair_committed) + SUM_W'(i_repair_forward)
      + SUM_W'(i_repair_base) + SUM_W'(i_repair_want)
  );
  assign repair_keep = top_sat(
      SUM_W'(i_repair_committed) + SUM_W'(i_repair_forward)
      + SUM_W'(i_repair_base) + SUM_W'(i_repair_keep)
  );
  assign repair_scale = (VARIANT == VARIANT_50G) ? i_repair_shift : '0;

  always_ff @(posedge i_clk) begin
    if (i_mark_valid) begin
      calc_top_data_r <= mark_top;
      calc_scaled_data_r <= mark_top >> mark_scale;
      calc_scaled_want_r <= mark_want >> mark_scale;
      calc_scaled_keep_r <= mark_top >> mark_scale;
      calc_want_r <= i_mark_units;
      calc_keep_r <= '0;
      calc_fec_r <= i_mark_fec;
      calc_shift_r <= i_mark_shift;
    end else begin
      calc_top_data_r <= repair_data;
      calc_scaled_data_r <= repair_data >> repair_scale;
      calc_scaled_want_r <= repair_want >> repair_scale;
      calc_scaled_keep_r <= repair_keep >> repair_scale;
      calc_want_r <= i_repair_want;
      calc_keep_r <= i_repair_keep;
      calc_fec_r <= i_repair_fec;
      calc_shift_r <= i_repair_shift;
    end
  end

  cq_charge_calc #(
      .VARIANT(VARIANT)
  ) u_calc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (1'b1),
      .i_clear      (~mark_valid_r[1] & ~i_repair_due),
      .i_top_data   (calc_top_data_r),
      .i_scaled_data(calc_scaled_data_r),
      .i_scaled_want(calc_scaled_want_r),
      .i_scaled_keep(calc_scaled_keep_r),
      .i_want       (calc_want_r),
      .i_keep       (calc_keep_r),
      .i_fec        (calc_fec_r),
      .i_shift      (calc_shift_r),
      .o_room       (o_repair_room),
      .o_room_pad   (o_repair_room_pad),
      .o_room_big   (o_repair_room_big),
      .o_cost_want  (o_repair_cost_want),
      .o_cost_keep  (o_repair_cost_keep),
      .o_cost_first (o_repair_cost_first)
  );

  // Sum the charges of the takings, each ONU's opening charge once
  // The opening charge is added a clock cycle after the taking and the cost from the
  // calculator's register, so the sum is complete four clock cycles after the taking.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= '0;
    end else begin
      mark_valid_r <= {mark_valid_r[1:0], i_mark_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= (i_mark_valid && !holds_r[i_mark_onu]) ? i_mark_charge : '0;
    end
  end

  assign pending = mark_valid_r[2] ? FIGURE_W'(o_repair_cost_want) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charges_r <= '0;
    end else if (i_comp_start) begin
      charges_r <= '0;
    end else begin
      charges_r <= charges_r + FIGURE_W'(open_r) + pending;
    end
  end

  assign o_charges = charges_r;

`ifndef SYNTHESIS
  // The estimate pass and the rounds never write in one clock cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_mark_valid && i_decide));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> !i_mark_valid && !i_decide);

  // A data total never falls inside a computation
  logic [GRANTED_W-1:0] check_before_r;
  logic [OIDX_W-1:0] check_onu_r;
  logic check_valid_r;
  always_ff @(posedge i_clk) begin
    check_valid_r <= i_rst_n & ~i_comp_start & (i_mark_valid | i_decide);
    check_onu_r <= i_mark_valid ? i_mark_onu : i_decide_onu;
    check_before_r <= i_mark_valid ? mark_granted : granted_r[i_decide_onu];
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> granted_r[check_onu_r] >= check_before_r);

  // A decision's total before it is the one its ONU holds
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide |-> granted_r[i_decide_onu] == ((i_decide_total > (GRANTED_W + 1)'(GRANTED_MAX))
      ? GRANTED_MAX : GRANTED_W'(i_decide_total)));

  // The charges of the estimate pass are summed before a round needs the calculator
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start || i_round_start |-> mark_valid_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mark_valid_r[1] && i_repair_due));
`endif

endmodule
