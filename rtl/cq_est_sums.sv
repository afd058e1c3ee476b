// Estimate pass figure sums

module cq_est_sums
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    localparam int RECORDS_W = 2,
    localparam int DROP_W = UNIT_W + 2,
    localparam int FIGURE_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pipeline hold and computation start
    input logic i_hold,
    input logic i_comp_start,

    // Need stage: the T-CONT's weight, its ONU's FEC, its need and non-assured residual
    input logic                i_need_active,
    input logic [WEIGHT_W-1:0] i_need_weight,
    input logic                i_need_fec,
    input logic [  UNIT_W-1:0] i_need,
    input logic [  UNIT_W-1:0] i_need_residual_na,

    // Write stage: the allocator's takings and drops
    input logic                 i_write,
    input logic                 i_took,
    input logic [RECORDS_W-1:0] i_records,
    input logic [   DROP_W-1:0] i_dropped,

    // Figures of the pass, held until the next computation
    output logic [   COUNT_W-1:0] o_records_taken,
    output logic [COST_SUM_W-1:0] o_weight_na,
    output logic [COST_SUM_W-1:0] o_weight_be,
    output logic [  FIGURE_W-1:0] o_dropped
);

  localparam int WEIGHTED_W = WEIGHT_W + COST_W;
  localparam logic [COST_W-1:0] FACTOR_PLAIN = COST_W'(1 << COST_FRAC);
  localparam logic [COST_W-1:0] FACTOR_FEC = COST_W'((1 << COST_FRAC) + fec_cost(VARIANT));

  logic [COUNT_W-1:0] records_taken_r;
  logic [COST_SUM_W-1:0] weight_na_r;
  logic [COST_SUM_W-1:0] weight_be_r;
  logic [WEIGHTED_W-1:0] weighted;
  logic [WEIGHTED_W-1:0] weighted_na_r;
  logic [WEIGHTED_W-1:0] weighted_be_r;
  logic [FIGURE_W-1:0] dropped_r;
  logic [DROP_W-1:0] dropped_step_r;

  // Weigh the T-CONT with its ONU's cost factor
  assign weighted = WEIGHTED_W'(i_need_weight)
      * WEIGHTED_W'(i_need_fec ? FACTOR_FEC : FACTOR_PLAIN);

  // Keep the weight of each tier that the need reaches
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      weighted_na_r <= (i_need_active & (i_need_residual_na != '0)) ? weighted : '0;
      weighted_be_r <= (i_need_active & (i_need != i_need_residual_na)) ? weighted : '0;
    end
  end

  // Sum the figures of the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      records_taken_r <= '0;
      weight_na_r <= '0;
      weight_be_r <= '0;
    end else if (i_comp_start) begin
      records_taken_r <= '0;
      weight_na_r <= '0;
      weight_be_r <= '0;
    end else if (i_write) begin
      if (i_took) begin
        records_taken_r <= records_taken_r + COUNT_W'(i_records);
      end
      weight_na_r <= weight_na_r + COST_SUM_W'(weighted_na_r);
      weight_be_r <= weight_be_r + COST_SUM_W'(weighted_be_r);
    end
  end

  // Add the dropped units to the pass's figure a clock cycle after their write-back
  // The allocator picks them and adds the aged carry after its output register, so the figure's
  // adder takes them from a register of their own. The figure is read only when the list is
  // done, long after the pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_step_r <= '0;
      dropped_r <= '0;
    end else begin
      dropped_step_r <= i_write ? i_dropped : '0;
      if (i_comp_start) begin
        dropped_r <= '0;
      end else begin
        dropped_r <= dropped_r + FIGURE_W'(dropped_step_r);
      end
    end
  end

  assign o_records_taken = records_taken_r;
  assign o_weight_na = weight_na_r;
  assign o_weight_be = weight_be_r;
  assign o_dropped = dropped_r;

`ifndef SYNTHESIS
  // The records taken stay inside the frame's records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      records_taken_r <= COUNT_W'(RECORDS_PER_FRAME));

  // No dropped units wait to be added when a computation starts
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_start |-> dropped_step_r == '0);
`endif

endmodule
