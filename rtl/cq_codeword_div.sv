// Codeword count divider

module cq_codeword_div
  import cq_pkg::*;
#(
    parameter int DIVISOR = 54,
    parameter int IN_W = 19,
    parameter int OUT_W = IN_W
) (
    input  logic [   IN_W-1:0] i_value,
    input  logic [SHIFT_W-1:0] i_shift,
    output logic [  OUT_W-1:0] o_quotient
);

  // Exact reciprocal of the divisor
  // With M = ceil(2^k / DIVISOR) and M x DIVISOR - 2^k <= 2^(k - IN_W), floor(x x M / 2^k) equals
  // floor(x / DIVISOR) for every x below 2^IN_W, so no correction step follows the product.
  // These functions run at elaboration only, so they are kept out of coverage.
  /* verilator coverage_off */
  function automatic longint reciprocal_of(input int shift);
    return ((longint'(1) << shift) + longint'(DIVISOR) - 1) / longint'(DIVISOR);
  endfunction

  function automatic int reciprocal_shift();
    for (int shift = IN_W; shift < IN_W + 24; shift++) begin
      if (reciprocal_of(
              shift
          ) * longint'(DIVISOR) - (longint'(1) << shift) <= (longint'(1) << (shift - IN_W))) begin
        return shift;
      end
    end
    return 0;
  endfunction
  /* verilator coverage_on */

  localparam int RECIP_SHIFT = reciprocal_shift();
  localparam longint RECIPROCAL = reciprocal_of(RECIP_SHIFT);
  localparam int MULT_W = $clog2(RECIPROCAL + 1);
  localparam int PRODUCT_W = IN_W + MULT_W;

  if (RECIP_SHIFT == 0 || IN_W > 40
      || (longint'(1) << IN_W) / longint'(DIVISOR) >= (longint'(1) << OUT_W))
  begin : g_reciprocal_check
    $error("cq_codeword_div finds no exact reciprocal or its quotient is too wide");
  end

  logic [IN_W-1:0] scaled;
  // The quotient of the largest input fits OUT_W bits, so the product's top bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drop the rate shift, then multiply by the reciprocal
  // The divisor at rate shift s is DIVISOR x 2^s, and floor(x / (D x 2^s)) = floor((x >> s) / D).
  assign scaled = i_value >> i_shift;
  assign product = PRODUCT_W'(scaled) * PRODUCT_W'(RECIPROCAL);
  assign o_quotient = OUT_W'(product >> RECIP_SHIFT);

endmodule
