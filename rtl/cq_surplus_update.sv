// Surplus update stage

module cq_surplus_update
  import cq_pkg::*;
#(
    parameter  int VARIANT    = VARIANT_XGS,
    localparam int WEIGHTED_W = WEIGHT_W + COST_W
) (
    // Clock, reset and the stage's advance, for the assertions only
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,

    // The T-CONT in the given stage and its grant; the credit holds the deficit in a later round
    input logic                                     i_later,
    input logic                                     i_valid,
    input cq_surplus_tcont_t                        i_tcont,
    input logic                                     i_handled,
    input logic signed       [SURPLUS_CREDIT_W-1:0] i_credit,
    input logic              [          UNIT_W-1:0] i_want,
    input logic                                     i_fec,
    input logic              [          UNIT_W-1:0] i_given,

    // Its new figures, whether a first round left it unmet, and its weight for a later round
    output cq_surplus_tcont_t                  o_tcont,
    output logic                               o_unmet,
    output logic                               o_later_add,
    output logic              [WEIGHTED_W-1:0] o_weighted
);

  localparam int SPEND_W = DEFICIT_W + 11;

  // Grant steps of one, two and three records
  localparam logic [UNIT_W:0] SPLIT = (UNIT_W + 1)'(split_units(VARIANT));
  localparam logic [UNIT_W:0] SPLIT_TWICE = (UNIT_W + 1)'(2 * split_units(VARIANT));
  localparam logic [UNIT_W:0] SPLIT_THRICE = (UNIT_W + 1)'(3 * split_units(VARIANT));
  localparam logic signed [SPEND_W-1:0] DEFICIT_MAX = SPEND_W'((1 << (DEFICIT_W - 1)) - 1);
  localparam logic signed [SPEND_W-1:0] DEFICIT_MIN = -SPEND_W'(1 << (DEFICIT_W - 1));

  // Cost factors of a later round's weights
  localparam logic [COST_W-1:0] FACTOR_PLAIN = COST_W'(1 << COST_FRAC);
  localparam logic [COST_W-1:0] FACTOR_FEC = COST_W'((1 << COST_FRAC) + fec_cost(VARIANT));

  logic [UNIT_W:0] grant_after;
  logic [UNIT_W-1:0] residual_after;
  logic signed [SPEND_W-1:0] deficit_base;
  logic signed [SPEND_W-1:0] deficit_spent;
  logic signed [DEFICIT_W-1:0] deficit_after;

  // Update the T-CONT's figures
  always_comb begin
    grant_after = {1'b0, i_tcont.grant} + {1'b0, i_given};
    residual_after = i_tcont.residual - i_given;
    deficit_base = SPEND_W'(i_credit);
    deficit_spent = deficit_base - $signed(SPEND_W'({i_given, DEFICIT_FRAC'(0)}));
    if (deficit_spent > DEFICIT_MAX) begin
      deficit_after = DEFICIT_MAX[DEFICIT_W-1:0];
    end else if (deficit_spent < DEFICIT_MIN) begin
      deficit_after = DEFICIT_MIN[DEFICIT_W-1:0];
    end else begin
      deficit_after = deficit_spent[DEFICIT_W-1:0];
    end
    o_tcont = i_tcont;
    if (i_handled) begin
      o_tcont.grant = grant_after[UNIT_W-1:0];
      o_tcont.records = surplus_records(VARIANT, grant_after);
      o_tcont.residual = residual_after;
      o_tcont.deficit = (residual_after == '0) ? '0 : deficit_after;
    end
    o_unmet = i_handled & ~i_later & (i_given < i_want);
    o_later_add = i_handled & ~i_later & (residual_after != '0) & (grant_after != '0)
        & (grant_after != SPLIT) & (grant_after != SPLIT_TWICE) & (grant_after != SPLIT_THRICE);
  end

  // Weigh a later round's candidate with its ONU's cost factor
  assign o_weighted = WEIGHTED_W'(i_tcont.weight) * WEIGHTED_W'(i_fec ? FACTOR_FEC : FACTOR_PLAIN);

`ifndef SYNTHESIS
  // A grant never passes the residual or three records
  // A fit holds the stage with its provisional grant until the fitted one replaces it, so only
  // the grant that goes on is checked.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_handled && i_advance |-> i_given <= i_tcont.residual
      && grant_after <= SPLIT_THRICE);
`endif

endmodule
