// Surplus predicted totals

module cq_surplus_predict
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT)
) (
    // Clock and reset, for the assertions only
    input logic i_clk,
    input logic i_rst_n,

    // Round figures
    input logic               i_later,
    input logic [COUNT_W-1:0] i_free_records,

    // Stage 4: the predicted given and the sums ahead, from the T-CONT in stage 3
    input logic                              i_handled_3,
    input logic                [        1:0] i_records_3,
    input logic                [ OIDX_W-1:0] i_onu_3,
    input logic                              i_ploam_3,
    input logic                [SHIFT_W-1:0] i_shift_3,
    input cq_surplus_request_t               i_request_3,

    // The predictions of the older T-CONTs in stages 4 to 6, the T-CONT in the decision stage,
    // and the grant decided last, 0 unless the T-CONT decided took or was given units
    input logic [       2:0][UNIT_W-1:0] i_older_predicted,
    input logic                          i_decide_valid,
    input logic [OIDX_W-1:0]             i_decide_onu,
    input logic [UNIT_W-1:0]             i_last_given,

    output cq_surplus_prediction_t o_prediction_4,

    // Stage 5: the predicted total and its codeword sums, from the T-CONT in stage 4
    input  logic                                 i_valid_4,
    input  logic                                 i_ploam_4,
    input  logic             [      SHIFT_W-1:0] i_shift_4,
    input  logic             [       UNIT_W-1:0] i_want_4,
    input  logic             [       UNIT_W-1:0] i_keep_4,
    input  logic             [SURPLUS_SUM_W-1:0] i_ahead_4,
    input  logic             [SURPLUS_SUM_W-1:0] i_ahead_top_4,
    input  logic                                 i_behind_4,
    output cq_surplus_sums_t                     o_sums_5
);

  localparam int SPEC_W = SURPLUS_SUM_W;
  localparam int TOP_W = SURPLUS_TOP_W;
  localparam int DATA_BASE = fec_data(VARIANT, 0);

  // The burst's start data plus the codeword data less one, for the calculator's ceil(x / K)
  function automatic logic [SPEC_W-1:0] top_base(input logic ploam,
                                                 input logic [SHIFT_W-1:0] shift);
    return SPEC_W'(surplus_start(VARIANT, ploam, shift)) + (SPEC_W'(DATA_BASE) << shift) - 1'b1;
  endfunction

  // Saturate a codeword sum to the calculator's width
  function automatic logic [TOP_W-1:0] top_sat(input logic [SPEC_W-1:0] sum);
    return (sum > SPEC_W'({TOP_W{1'b1}})) ? '1 : TOP_W'(sum);
  endfunction

  // Running data totals
  logic [SPEC_W-1:0] ahead_sum;
  logic [SPEC_W-1:0] behind_given;
  logic [SPEC_W-1:0] top_sum;
  logic [ TOP_W-1:0] top_data;

  always_comb begin
    // Predict what the T-CONT is given when the capacity lasts
    // The records left only fall, so too few records now are too few at the decision.
    o_prediction_4.predicted = '0;
    if (i_handled_3) begin
      if (i_later || (COUNT_W'(i_request_3.extra) <= i_free_records)) begin
        o_prediction_4.predicted = i_request_3.want;
      end else if (i_records_3 != '0) begin
        o_prediction_4.predicted = i_request_3.keep;
      end
    end

    // Add the predictions of older T-CONTs of the same ONU and the grants decided since the read
    // The total was read before the grant decided as the T-CONT entered stage 3 was written, and
    // without the one decided a stage earlier if its write was still on its way, which the read
    // kept as pending; the T-CONT in the decision stage decides at this edge, in stage 4. Which of
    // them are of this T-CONT's ONU was found a stage earlier.
    ahead_sum = SPEC_W'(i_request_3.pending);
    for (int older = 0; older < 3; older++) begin
      if (i_request_3.older_same[older]) begin
        ahead_sum = ahead_sum + SPEC_W'(i_older_predicted[older]);
      end
    end
    if (i_request_3.last_same) begin
      ahead_sum = ahead_sum + SPEC_W'(i_last_given);
    end
    o_prediction_4.ahead = SPEC_W'(i_request_3.total) + ahead_sum;
    o_prediction_4.ahead_top = SPEC_W'(i_request_3.total) + ahead_sum +
        top_base(i_ploam_3, i_shift_3);
    o_prediction_4.behind = i_decide_valid & (i_decide_onu == i_onu_3);

    // Add the grant decided behind the T-CONT, then form each total plus K - 1, saturating
    // A predicted total is exact below 2^17 whenever the prediction holds, and the stale check
    // catches every other one. The calculator's quotients take the sums shifted right by the
    // rate shift, whose select is ready long before the sums.
    behind_given = i_behind_4 ? SPEC_W'(i_last_given) : '0;
    o_sums_5.granted = i_ahead_4 + behind_given;
    top_sum = i_ahead_top_4 + behind_given;
    top_data = top_sat(top_sum);
    o_sums_5.top_data = top_data;
    o_sums_5.scaled_data = top_data >> i_shift_4;
    o_sums_5.scaled_want = top_sat(top_sum + SPEC_W'(i_want_4)) >> i_shift_4;
    o_sums_5.scaled_keep = top_sat(top_sum + SPEC_W'(i_keep_4)) >> i_shift_4;
  end

`ifndef SYNTHESIS
  // The checked total and the calculator's totals come from one forwarded sum
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid_4 |-> o_sums_5.top_data == top_sat(
      o_sums_5.granted + top_base(i_ploam_4, i_shift_4)
  ));
`endif

endmodule
