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
    input logic              i_decide,
    input logic [OIDX_W-1:0] i_decide_onu,
    input logic [UNIT_W-1:0] i_decide_given,
    input logic              i_decide_take,
    input logic              i_decide_spent,
    input logic              i_decide_shut,

    // Recalculation of the charges of the T-CONT in the decision stage, from its ONU's total,
    // three clock cycles later
    input  logic [   START_W-1:0] i_repair_start,
    input  logic [    UNIT_W-1:0] i_repair_want,
    input  logic [    UNIT_W-1:0] i_repair_keep,
    input  logic                  i_repair_fec,
    input  logic [   SHIFT_W-1:0] i_repair_shift,
    output logic [    ROOM_W-1:0] o_repair_room,
    output logic [COST_FIG_W-1:0] o_repair_cost_want,
    output logic [COST_FIG_W-1:0] o_repair_cost_keep,
    output logic [COST_FIG_W-1:0] o_repair_cost_first
);

  localparam int TOP_W = UNIT_W + 2;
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
  logic [1:0] mark_valid_r;
  logic [CHARGE_W-1:0] open_r;
  logic [FIGURE_W-1:0] charges_r;
  logic [FIGURE_W-1:0] pending;
  logic [GRANTED_W:0] decide_sum;

  // Shared calculator operands
  logic [TOP_W-1:0] repair_top;
  logic [TOP_W-1:0] calc_top_data_r;
  logic [TOP_W-1:0] calc_top_want_r;
  logic [TOP_W-1:0] calc_top_keep_r;
  logic [UNIT_W-1:0] calc_want_r;
  logic [UNIT_W-1:0] calc_keep_r;
  logic calc_fec_r;
  logic [SHIFT_W-1:0] calc_shift_r;
  logic [COST_FIG_W-1:0] calc_cost_want_next;

  // Sum of a total and the codeword data less one, the first operand of ceil(x / K)
  function automatic logic [TOP_W-1:0] top_of(input logic [GRANTED_W-1:0] granted,
                                              input logic [START_W-1:0] start,
                                              input logic [SHIFT_W-1:0] shift);
    return TOP_W'(granted) + TOP_W'(start) + (TOP_W'(DATA_BASE) << shift) - 1'b1;
  endfunction

  // Read the totals
  assign o_spec_granted = granted_r[i_spec_onu];
  assign o_check_granted = granted_r[i_check_onu];
  assign o_check_holds = holds_r[i_check_onu];
  assign o_check_spent = spent_r[i_check_onu];
  assign o_check_shut = shut_r[i_check_onu];

  // Grow the totals, saturating, by estimate-pass takings and round decisions
  // A total at its largest value already costs more than a frame, so the capacity is 0 then.
  assign mark_granted = granted_r[i_mark_onu];
  assign mark_sum = {1'b0, mark_granted} + (GRANTED_W + 1)'(i_mark_units);
  assign decide_sum = {1'b0, granted_r[i_decide_onu]} + (GRANTED_W + 1)'(i_decide_given);

  always_ff @(posedge i_clk) begin
    if (i_comp_start) begin
      for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
        granted_r[onu] <= '0;
      end
    end else if (i_mark_valid) begin
      granted_r[i_mark_onu] <= mark_sum[GRANTED_W] ? GRANTED_MAX : mark_sum[GRANTED_W-1:0];
    end else if (i_decide) begin
      granted_r[i_decide_onu] <= decide_sum[GRANTED_W] ? GRANTED_MAX : decide_sum[GRANTED_W-1:0];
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
  // recalculation
  assign mark_start = i_mark_ploam ? START_W'(PLOAM_BASE) << i_mark_shift : '0;
  assign mark_top   = top_of(mark_granted, mark_start, i_mark_shift);
  assign repair_top = top_of(granted_r[i_decide_onu], i_repair_start, i_repair_shift);

  always_ff @(posedge i_clk) begin
    if (i_mark_valid) begin
      calc_top_data_r <= mark_top;
      calc_top_want_r <= TOP_W'(mark_granted) + TOP_W'(i_mark_units) + TOP_W'(mark_start)
          + (TOP_W'(DATA_BASE) << i_mark_shift) - 1'b1;
      calc_top_keep_r <= mark_top;
      calc_want_r <= i_mark_units;
      calc_keep_r <= '0;
      calc_fec_r <= i_mark_fec;
      calc_shift_r <= i_mark_shift;
    end else begin
      calc_top_data_r <= repair_top;
      calc_top_want_r <= repair_top + TOP_W'(i_repair_want);
      calc_top_keep_r <= repair_top + TOP_W'(i_repair_keep);
      calc_want_r <= i_repair_want;
      calc_keep_r <= i_repair_keep;
      calc_fec_r <= i_repair_fec;
      calc_shift_r <= i_repair_shift;
    end
  end

  cq_charge_calc #(
      .VARIANT(VARIANT)
  ) u_calc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (1'b1),
      .i_top_data      (calc_top_data_r),
      .i_top_want      (calc_top_want_r),
      .i_top_keep      (calc_top_keep_r),
      .i_want          (calc_want_r),
      .i_keep          (calc_keep_r),
      .i_fec           (calc_fec_r),
      .i_shift         (calc_shift_r),
      .o_room          (o_repair_room),
      .o_cost_want_next(calc_cost_want_next),
      .o_cost_want     (o_repair_cost_want),
      .o_cost_keep     (o_repair_cost_keep),
      .o_cost_first    (o_repair_cost_first)
  );


  // Sum the charges of the takings, each ONU's opening charge once
  // The opening charge is added a clock cycle after the taking and the cost as the calculator
  // forms it, so the sum is complete three clock cycles after the taking.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= '0;
    end else begin
      mark_valid_r <= {mark_valid_r[0], i_mark_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= (i_mark_valid && !holds_r[i_mark_onu]) ? i_mark_charge : '0;
    end
  end

  assign pending = mark_valid_r[1] ? FIGURE_W'(calc_cost_want_next) : '0;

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

  // The charges of the estimate pass are summed before a round needs the calculator
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start || i_round_start |-> mark_valid_r == '0);
`endif

endmodule
