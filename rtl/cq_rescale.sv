// Rate-change rescale of the T-CONT state

module cq_rescale
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS
) (
    input logic i_clk,
    input logic i_rst_n,

    // T-CONT as read, with its ONU's rate shift
    input  logic                    i_valid,
    input  logic                    i_active,
    // A one-rate variant never initializes a rate
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    i_init,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_opens_cycle,
    input  logic      [SHIFT_W-1:0] i_shift,
    input  cq_state_t               i_state,
    output cq_state_t               o_state,
    output logic                    o_freeze
);

  localparam int STEP_W = SHIFT_W + 1;
  localparam int STEP_MAX = (1 << SHIFT_W) - 1;
  localparam int RAISED_UNITS_W = UNIT_W + STEP_MAX;
  localparam int RAISED_WIDE_W = OCCUPANCY_W + STEP_MAX;
  localparam int RAISED_DEFICIT_W = DEFICIT_W + STEP_MAX;
  localparam logic signed [RAISED_DEFICIT_W-1:0] DEFICIT_MAX =
      RAISED_DEFICIT_W'((1 << (DEFICIT_W - 1)) - 1);
  localparam logic signed [RAISED_DEFICIT_W-1:0] DEFICIT_MIN = -(DEFICIT_MAX + 1);

  if (INTEGRAL_W != OCCUPANCY_W) begin : g_width_check
    $error("cq_rescale scales the integral and the occupancy with one function");
  end

  // Scale a 16-bit figure by 2^steps, saturating upwards
  function automatic logic [UNIT_W-1:0] scale_units(input logic [UNIT_W-1:0] value,
                                                    input logic signed [STEP_W-1:0] steps);
    logic [RAISED_UNITS_W-1:0] raised;
    raised = RAISED_UNITS_W'(value) << unsigned'(steps);
    if (steps < 0) begin
      scale_units = value >> unsigned'(-steps);
    end else if (raised[RAISED_UNITS_W-1:UNIT_W] != '0) begin
      scale_units = '1;
    end else begin
      scale_units = raised[UNIT_W-1:0];
    end
  endfunction

  // Scale a 24-bit figure by 2^steps, saturating upwards
  function automatic logic [OCCUPANCY_W-1:0] scale_wide(input logic [OCCUPANCY_W-1:0] value,
                                                        input logic signed [STEP_W-1:0] steps);
    logic [RAISED_WIDE_W-1:0] raised;
    raised = RAISED_WIDE_W'(value) << unsigned'(steps);
    if (steps < 0) begin
      scale_wide = value >> unsigned'(-steps);
    end else if (raised[RAISED_WIDE_W-1:OCCUPANCY_W] != '0) begin
      scale_wide = '1;
    end else begin
      scale_wide = raised[OCCUPANCY_W-1:0];
    end
  endfunction

  // Scale a signed deficit by 2^steps, flooring downwards and saturating upwards
  function automatic logic signed [DEFICIT_W-1:0] scale_deficit(
      input logic signed [DEFICIT_W-1:0] value, input logic signed [STEP_W-1:0] steps);
    logic signed [RAISED_DEFICIT_W-1:0] raised;
    raised = RAISED_DEFICIT_W'(value) <<< unsigned'(steps);
    if (steps < 0) begin
      scale_deficit = value >>> unsigned'(-steps);
    end else if (raised > DEFICIT_MAX) begin
      scale_deficit = DEFICIT_W'(DEFICIT_MAX);
    end else if (raised < DEFICIT_MIN) begin
      scale_deficit = DEFICIT_W'(DEFICIT_MIN);
    end else begin
      scale_deficit = raised[DEFICIT_W-1:0];
    end
  endfunction

  logic signed [STEP_W-1:0] steps;
  logic rate_change;

  if (VARIANT == VARIANT_50G) begin : g_rates
    // Find the steps from the state's rate to the ONU's
    assign steps = $signed({1'b0, i_shift}) - $signed({1'b0, i_state.rate_shift});
    assign rate_change = i_active & ~i_init & (i_shift != i_state.rate_shift);

    // Rescale on a rate change, then hold the PI update until a DBA-cycle opening has passed
    always_comb begin
      o_state  = i_state;
      o_freeze = 1'b0;
      if (i_active && i_init) begin
        o_state.rate_shift = i_shift;
      end else if (rate_change) begin
        o_state.demand = scale_units(i_state.demand, steps);
        o_state.carry = scale_units(i_state.carry, steps);
        o_state.unserved = scale_units(i_state.unserved, steps);
        o_state.fc_backlog = scale_units(i_state.fc_backlog, steps);
        o_state.epoch_mean = scale_units(i_state.epoch_mean, steps);
        o_state.integral = scale_wide(i_state.integral, steps);
        o_state.remaining = scale_wide(i_state.remaining, steps);
        o_state.deficit_na = scale_deficit(i_state.deficit_na, steps);
        o_state.deficit_be = scale_deficit(i_state.deficit_be, steps);
        o_state.rate_shift = i_shift;
        o_state.rescale_hold = 1'b1;
        o_freeze = 1'b1;
      end else if (i_active && !i_init && i_state.rescale_hold) begin
        o_state.rescale_hold = ~i_opens_cycle;
        o_freeze = 1'b1;
      end
    end
  end else begin : g_one_rate
    // Other variants run at one rate and keep the state as it is
    assign steps = '0;
    assign rate_change = 1'b0;
    assign o_state = i_state;
    assign o_freeze = 1'b0;
  end

`ifndef SYNTHESIS
  // A T-CONT leaves at its ONU's rate
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_active && VARIANT == VARIANT_50G |-> o_state.rate_shift == i_shift);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_active && VARIANT == VARIANT_50G |-> int'(i_shift) <= rate_shift_max(
      VARIANT
  ));

  // Only a rate change rescales, and it always sets the hold
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !rate_change |-> o_state.demand == i_state.demand
      && o_state.integral == i_state.integral && o_state.carry == i_state.carry
      && o_state.deficit_na == i_state.deficit_na && o_state.deficit_be == i_state.deficit_be);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && rate_change |-> o_state.rescale_hold && o_freeze);

  // A rescale never changes the sign of a deficit, and a shift down rounds towards minus infinity
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && rate_change |-> o_state.deficit_na[DEFICIT_W-1] == i_state.deficit_na[DEFICIT_W-1]
      && o_state.deficit_be[DEFICIT_W-1] == i_state.deficit_be[DEFICIT_W-1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && rate_change && steps < 0 |-> o_state.demand <= i_state.demand
      && o_state.remaining <= i_state.remaining);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && rate_change && steps > 0 |-> o_state.demand >= i_state.demand
      && o_state.remaining >= i_state.remaining);

  // The hold clears only at a DBA-cycle opening and freezes until then
  if (VARIANT == VARIANT_50G) begin : g_hold_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_active && !i_init && i_state.rescale_hold |-> o_freeze);
  end else begin : g_one_rate_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> o_state == i_state && !o_freeze);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !rate_change && i_state.rescale_hold && !o_state.rescale_hold |-> i_opens_cycle);

  // An inactive T-CONT keeps its state
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_active |-> o_state == i_state && !o_freeze);
`endif

endmodule
