// PI lane multiplier

module cq_pi_multiply
  import cq_pkg::*;
#(
    localparam int FACTOR_W = 16,
    localparam int MULTIPLICAND_W = 16,
    localparam int TRIPLE_W = MULTIPLICAND_W + 2,
    localparam int OFFSET_W = 18,
    localparam int PRODUCT_W = 34
) (
    input  logic                             i_clk,
    input  logic                             i_stall,
    // Reset and valid reach the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [MULTIPLICAND_W-1:0] i_multiplicand,
    input  logic        [      TRIPLE_W-1:0] i_triple,
    input  logic        [      FACTOR_W-1:0] i_factor,
    input  logic signed [      OFFSET_W-1:0] i_offset,
    output logic        [     PRODUCT_W-1:0] o_product
);

  localparam int DIGIT_W = 2;
  localparam int DIGITS = FACTOR_W / DIGIT_W;
  localparam int DIGITS_PER_HALF = DIGITS / 2;
  localparam int HALF_SHIFT = DIGITS_PER_HALF * DIGIT_W;
  localparam int HALF_W = TRIPLE_W + HALF_SHIFT - DIGIT_W;
  localparam int OFFSET_SHIFT = 2 * HALF_SHIFT;

  if (DIGITS * DIGIT_W != FACTOR_W || PRODUCT_W < OFFSET_W + OFFSET_SHIFT) begin : g_width_check
    $error("cq_pi_multiply needs whole digit pairs and room for the offset");
  end

  // Multiple of the multiplicand by one digit, from the multiplicand and its triple
  function automatic logic [TRIPLE_W-1:0] digit_product(input logic [DIGIT_W-1:0] digit,
                                                        input logic [MULTIPLICAND_W-1:0] value,
                                                        input logic [TRIPLE_W-1:0] triple);
    case (digit)
      2'd0: return '0;
      2'd1: return TRIPLE_W'(value);
      2'd2: return TRIPLE_W'(value) << 1;
      default: return triple;
    endcase
  endfunction

  logic [TRIPLE_W-1:0] part_r[DIGITS];
  logic signed [OFFSET_W-1:0] offset_r;
  logic [HALF_W-1:0] half_r[2];
  logic signed [OFFSET_W-1:0] half_offset_r;
  logic [HALF_W-1:0] half_sum[2];
  logic [PRODUCT_W-1:0] product_r;

  // Sum the digits of each factor byte
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      half_sum[half] = '0;
      for (int d = 0; d < DIGITS_PER_HALF; d++) begin
        half_sum[half] = half_sum[half] +
            (HALF_W'(part_r[half*DIGITS_PER_HALF+d]) << (d * DIGIT_W));
      end
    end
  end

  // Select each digit's multiple, sum each byte, then add the bytes and the offset
  // The sum is taken modulo 2^PRODUCT_W; the callers read bits that the true sum fills.
  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      for (int d = 0; d < DIGITS; d++) begin
        part_r[d] <= digit_product(i_factor[d*DIGIT_W+:DIGIT_W], i_multiplicand, i_triple);
      end
      offset_r <= i_offset;
      half_r[0] <= half_sum[0];
      half_r[1] <= half_sum[1];
      half_offset_r <= offset_r;
      product_r <= PRODUCT_W'(half_r[0]) + (PRODUCT_W'(half_r[1]) << HALF_SHIFT) +
          (PRODUCT_W'(half_offset_r) << OFFSET_SHIFT);
    end
  end

  assign o_product = product_r;

`ifndef SYNTHESIS
  // The triple is three times the multiplicand
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_triple == TRIPLE_W'(i_multiplicand) + (TRIPLE_W'(i_multiplicand) << 1));
`endif

endmodule
