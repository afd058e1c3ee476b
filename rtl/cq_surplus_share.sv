// Surplus share stages

module cq_surplus_share
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS
) (
    // Clock and reset, for the assertions only
    input logic i_clk,
    input logic i_rst_n,

    // Round figures
    input logic                    i_later,
    input logic [   QUANTUM_W-1:0] i_quantum,
    input logic [DEFICIT_FRAC-1:0] i_fraction,

    // Stage 1: q x w in halves, the room left in the records and the reach of a grant
    input  logic                             i_active_0,
    input  logic              [WEIGHT_W-1:0] i_weight_0,
    input  logic              [  UNIT_W-1:0] i_residual_0,
    input  logic              [  UNIT_W-1:0] i_grant_0,
    input  logic              [         1:0] i_records_0,
    output cq_surplus_parts_t                o_parts_1,

    // Stage 2: the credit, a later round's share and the record steps, and the remainder
    input  logic signed       [   DEFICIT_W-1:0] i_deficit_1,
    input  logic              [      UNIT_W-1:0] i_residual_1,
    input  logic              [      UNIT_W-1:0] i_grant_1,
    input  logic              [             1:0] i_records_1,
    input  cq_surplus_parts_t                    i_parts_1,
    output cq_surplus_claim_t                    o_claim_2,
    output logic              [DEFICIT_FRAC-1:0] o_fraction,

    // Stage 3: the want, its extra records and the keep, with the ONU's committed total
    input  logic                             i_valid_2,
    input  logic                [UNIT_W-1:0] i_grant_2,
    input  logic                [       1:0] i_records_2,
    input  logic                [UNIT_W-1:0] i_room_2,
    input  logic                [UNIT_W-1:0] i_reach_2,
    input  cq_surplus_claim_t                i_claim_2,
    input  logic                [  UNIT_W:0] i_total,
    input  logic                [UNIT_W-1:0] i_pending,
    input  logic                [       2:0] i_older_same,
    input  logic                             i_last_same,
    output cq_surplus_request_t              o_request_3
);

  // Operand widths
  localparam int QUANTUM_HALF_W = QUANTUM_W / 2;
  localparam int PRODUCT_W = QUANTUM_W + WEIGHT_W;
  localparam int CREDIT_W = SURPLUS_CREDIT_W;
  localparam int CREDIT_UNITS_W = CREDIT_W - DEFICIT_FRAC;
  localparam int SHARE_SUM_W = UNIT_W + DEFICIT_FRAC;
  localparam int RECORDS_W = 2;

  // Grant steps of one, two and three records
  localparam logic [UNIT_W:0] SPLIT = (UNIT_W + 1)'(split_units(VARIANT));
  localparam logic [UNIT_W:0] SPLIT_TWICE = (UNIT_W + 1)'(2 * split_units(VARIANT));
  localparam logic [UNIT_W:0] SPLIT_THRICE = (UNIT_W + 1)'(3 * split_units(VARIANT));

  // Room left in a T-CONT's records
  function automatic logic [UNIT_W-1:0] room_in(input logic [RECORDS_W-1:0] records,
                                                input logic [UNIT_W-1:0] grant);
    logic [UNIT_W:0] top;
    case (records)
      2'd1: top = SPLIT;
      2'd2: top = SPLIT_TWICE;
      2'd3: top = SPLIT_THRICE;
      default: top = '0;
    endcase
    return ({1'b0, grant} < top) ? UNIT_W'(top - {1'b0, grant}) : '0;
  endfunction

  // Working values
  logic [UNIT_W-1:0] headroom;
  logic [SHARE_SUM_W-1:0] product_share;
  logic [UNIT_W-1:0] share_before;
  logic share_over;
  logic [CREDIT_UNITS_W-1:0] credit_units;
  logic [UNIT_W-1:0] share_units;
  logic [UNIT_W-1:0] want;
  logic [UNIT_W:0] grant_wanted;
  logic [UNIT_W:0] grant_reach;
  logic [UNIT_W:0] grant_share;
  logic [RECORDS_W-1:0] credit_records;
  logic [RECORDS_W-1:0] want_records;

  always_comb begin
    // Start q x w, find the room left in the records and the reach of a grant
    o_parts_1.part_low = i_quantum[QUANTUM_HALF_W-1:0] * i_weight_0;
    o_parts_1.part_high = i_quantum[QUANTUM_W-1:QUANTUM_HALF_W] * i_weight_0;
    o_parts_1.room = room_in(i_records_0, i_grant_0);
    headroom = UNIT_W'(SPLIT_THRICE - {1'b0, i_grant_0});
    o_parts_1.reach = (headroom < i_residual_0) ? headroom : i_residual_0;
    o_parts_1.hungry = i_active_0 & (i_weight_0 != '0) & (i_residual_0 != '0);

    // Sum q x w, add the deficit, bound a later round's share
    // A later round adds the remainder it carries, which stays 0 in a first round. The credit is
    // one sum of the deficit and both halves, and the share's bound compares the share before it
    // with the sum of q x w and the remainder in one subtract, so no compare waits on a sum.
    product_share = SHARE_SUM_W'(i_parts_1.part_low)
        + SHARE_SUM_W'({i_parts_1.part_high, QUANTUM_HALF_W'(0)}) + SHARE_SUM_W'(i_fraction);
    o_claim_2.credit = CREDIT_W'(i_deficit_1) + $signed({2'b00, PRODUCT_W'(i_parts_1.part_low)}) +
        $signed({2'b00, PRODUCT_W'({i_parts_1.part_high, QUANTUM_HALF_W'(0)})});
    share_units = product_share[SHARE_SUM_W-1:DEFICIT_FRAC];
    share_before = (i_parts_1.room < i_residual_1) ? i_parts_1.room : i_residual_1;
    share_over = PRODUCT_W'({share_before, DEFICIT_FRAC'(0)}) > PRODUCT_W'(i_parts_1.part_low)
        + PRODUCT_W'({i_parts_1.part_high, QUANTUM_HALF_W'(0)}) + PRODUCT_W'(i_fraction);
    o_claim_2.share = share_over ? share_units : share_before;
    o_claim_2.handled = i_parts_1.hungry;
    o_fraction = product_share[DEFICIT_FRAC-1:0];

    // Count the records of the grant and its reach, and the room below each record step
    // Records grow with the amount, so the records of the grant and the want are the fewer of
    // those for the reach and for the credit, and the credit is compared with the steps directly.
    grant_reach = {1'b0, i_grant_1} + {1'b0, i_parts_1.reach};
    o_claim_2.reach_records = surplus_records(VARIANT, grant_reach);
    o_claim_2.past_one = {1'b0, i_grant_1} > SPLIT;
    o_claim_2.past_two = {1'b0, i_grant_1} > SPLIT_TWICE;
    o_claim_2.below_one = UNIT_W'(SPLIT - {1'b0, i_grant_1});
    o_claim_2.below_two = UNIT_W'(SPLIT_TWICE - {1'b0, i_grant_1});
    if (i_later) begin
      o_claim_2.handled = i_parts_1.hungry & (i_records_1 != '0) & (i_parts_1.room != '0);
    end

    // Bound the first round's want, count its extra records
    credit_units = i_claim_2.credit[CREDIT_W-1] ? '0 : i_claim_2.credit[CREDIT_W-1:DEFICIT_FRAC];
    want = i_reach_2;
    if (CREDIT_UNITS_W'(want) > credit_units) begin
      want = UNIT_W'(credit_units);
    end
    if (i_later) begin
      want = i_claim_2.share;
    end
    grant_wanted   = {1'b0, i_grant_2} + {1'b0, want};
    credit_records = RECORDS_W'(1);
    if ((i_grant_2 == '0) && (credit_units == '0)) begin
      credit_records = RECORDS_W'(0);
    end else if (i_claim_2.past_two || (credit_units > CREDIT_UNITS_W'(i_claim_2.below_two))) begin
      credit_records = RECORDS_W'(3);
    end else if (i_claim_2.past_one || (credit_units > CREDIT_UNITS_W'(i_claim_2.below_one))) begin
      credit_records = RECORDS_W'(2);
    end
    want_records = (credit_records < i_claim_2.reach_records) ? credit_records
        : i_claim_2.reach_records;
    grant_share = {1'b0, i_grant_2} + {1'b0, i_claim_2.share};
    if (i_later) begin
      want_records = surplus_records(VARIANT, grant_share);
    end
    o_request_3.want = want;
    o_request_3.extra = want_records - i_records_2;
    o_request_3.keep = (i_room_2 < want) ? i_room_2 : want;

    // Take the ONU's committed total, read two stages ahead of the sum, the grant still on its way
    // into it, and the older T-CONTs and the decision whose grants the sum is to add
    o_request_3.total = i_total;
    o_request_3.pending = i_pending;
    o_request_3.older_same = i_older_same;
    o_request_3.last_same = i_last_same;
  end

`ifndef SYNTHESIS
  // Records only grow
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid_2 && i_claim_2.handled |-> surplus_records(
      VARIANT, grant_wanted
  ) >= i_records_2);
`endif

endmodule
