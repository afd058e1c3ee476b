// Division by a constant

module cq_fec_divmod #(
    parameter int WIDTH = 17,
    parameter int DIVISOR = 54,
    parameter int SHIFT_W = 1,
    parameter int LATENCY = 2,
    localparam int SHIFT_MAX = (1 << SHIFT_W) - 1,
    localparam int QUOTIENT_W = $clog2(((1 << WIDTH) - 1) / DIVISOR + 1),
    localparam int REMAINDER_W = $clog2(DIVISOR) + SHIFT_MAX
) (
    input logic i_clk,
    input logic i_enable,

    // Dividend x and the shift s of the divisor DIVISOR x 2^s, registered while i_enable is high
    input logic [  WIDTH-1:0] i_dividend,
    input logic [SHIFT_W-1:0] i_shift,

    // floor(x / (DIVISOR x 2^s)) and the remainder, LATENCY clock cycles later
    output logic [ QUOTIENT_W-1:0] o_quotient,
    output logic [REMAINDER_W-1:0] o_remainder
);

  // The reciprocal is rounded down, so the first quotient is the true one or one below it.
  localparam int RECIP_W = WIDTH + 1 - $clog2(DIVISOR + 1) + 1;
  localparam int PRODUCT_W = WIDTH + RECIP_W;
  localparam logic [RECIP_W-1:0] RECIPROCAL = RECIP_W'((64'd1 << WIDTH) / DIVISOR);
  localparam int LOW_W = $clog2(DIVISOR) + 1;
  localparam logic [LOW_W-1:0] DIVISOR_LOW = LOW_W'(DIVISOR);

  // Product stage
  logic [WIDTH-1:0] scaled;
  logic [PRODUCT_W-1:0] product;
  logic [QUOTIENT_W-1:0] estimate;
  logic [LOW_W-1:0] scaled_low_p;
  logic [QUOTIENT_W-1:0] estimate_p;
  logic [SHIFT_W-1:0] shift_p;
  logic [SHIFT_MAX:0] low_bits_p;

  // Correction stage
  logic [LOW_W-1:0] first_remainder;
  logic over;
  logic [QUOTIENT_W-1:0] quotient;
  logic [LOW_W-1:0] base_remainder;
  logic [REMAINDER_W-1:0] remainder;

  if (DIVISOR < 2 || WIDTH < 2 || WIDTH > 32 || LATENCY < 0 || LATENCY > 2) begin : g_check
    $error("cq_fec_divmod needs DIVISOR >= 2, WIDTH from 2 to 32 and LATENCY from 0 to 2");
  end

  // Scale down by the shift and multiply by the reciprocal
  assign scaled   = i_dividend >> i_shift;
  assign product  = PRODUCT_W'(scaled) * PRODUCT_W'(RECIPROCAL);
  assign estimate = QUOTIENT_W'(product >> WIDTH);

  if (LATENCY >= 1) begin : g_product_reg
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        scaled_low_p <= LOW_W'(scaled);
        estimate_p <= estimate;
        shift_p <= i_shift;
        low_bits_p <= (SHIFT_MAX + 1)'(i_dividend);
      end
    end
  end else begin : g_product_wire
    assign scaled_low_p = LOW_W'(scaled);
    assign estimate_p = estimate;
    assign shift_p = i_shift;
    assign low_bits_p = (SHIFT_MAX + 1)'(i_dividend);
  end

  // Correct the estimate by one divisor at most
  // Only the low bits of the difference are formed, because it lies below twice the divisor.
  always_comb begin
    first_remainder = scaled_low_p - LOW_W'(WIDTH'(estimate_p) * WIDTH'(DIVISOR));
    over = first_remainder >= DIVISOR_LOW;
    quotient = estimate_p + QUOTIENT_W'(over);
    base_remainder = over ? first_remainder - DIVISOR_LOW : first_remainder;
  end

  // Put back the bits the shift dropped
  always_comb begin
    remainder = REMAINDER_W'(base_remainder) << shift_p;
    for (int bit_index = 0; bit_index < SHIFT_MAX; bit_index++) begin
      if (bit_index < int'(shift_p)) begin
        remainder[bit_index] = low_bits_p[bit_index];
      end
    end
  end

  if (LATENCY >= 2) begin : g_result_reg
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        o_quotient  <= quotient;
        o_remainder <= remainder;
      end
    end
  end else begin : g_result_wire
    assign o_quotient  = quotient;
    assign o_remainder = remainder;
  end

`ifndef SYNTHESIS
  // The estimate is never above the quotient
  // Checked ahead of the product registers, which start from any value after a random start.
  always_comb begin
    if (!$isunknown(scaled)) begin
      assert ((WIDTH + QUOTIENT_W)'(estimate) * DIVISOR <= (WIDTH + QUOTIENT_W)'(scaled));
    end
  end
`endif

endmodule
