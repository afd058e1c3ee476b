// Codeword count divider

module cq_codeword_div
  import cq_pkg::*;
#(
    parameter int DIVISOR = 54,
    parameter int IN_W = 19,
    parameter int OUT_W = IN_W
) (
    input  logic [ IN_W-1:0] i_value,
    output logic [OUT_W-1:0] o_quotient
);

  // Exact reciprocal of the divisor, and its digits
  // With M = ceil(2^k / DIVISOR) and M x DIVISOR - 2^k <= 2^(k - IN_W), floor(x x M / 2^k) equals
  // floor(x / DIVISOR) for every x below 2^IN_W, so no correction step follows the product. M is
  // written in signed digits with no two nonzero digits side by side, M = PLUS - MINUS, which
  // needs fewer nonzero digits than its bits. These functions run at elaboration only, so they
  // are kept out of coverage.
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

  function automatic longint digits_of(input longint value, input bit minus);
    longint rest;
    longint digits;
    rest   = value;
    digits = 0;
    for (int position = 0; position < 62; position++) begin
      if (rest[0]) begin
        if (rest[1]) begin
          rest = rest + 1;
          if (minus) digits[position] = 1'b1;
        end else begin
          rest = rest - 1;
          if (!minus) digits[position] = 1'b1;
        end
      end
      rest = rest >>> 1;
    end
    return digits;
  endfunction

  function automatic int count_of(input longint digits);
    int count;
    count = 0;
    for (int position = 0; position < 62; position++) begin
      count += int'(digits[position]);
    end
    return count;
  endfunction

  // Rows left after a layer of full adders, each turning three rows into two
  function automatic int rows_after(input int rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int layers_of(input int rows);
    int layers;
    int left;
    layers = 0;
    left   = rows;
    while (left > 2) begin
      left = rows_after(left);
      layers++;
    end
    return layers;
  endfunction
  /* verilator coverage_on */

  localparam int RECIP_SHIFT = reciprocal_shift();
  localparam longint RECIPROCAL = reciprocal_of(RECIP_SHIFT);
  localparam longint PLUS = digits_of(RECIPROCAL, 1'b0);
  localparam longint MINUS = digits_of(RECIPROCAL, 1'b1);
  localparam int MULT_W = $clog2(RECIPROCAL + 1);
  localparam int PRODUCT_W = IN_W + MULT_W;
  localparam int DIGITS = count_of(PLUS) + count_of(MINUS);
  localparam int ROWS = DIGITS + 1;
  localparam int LAYERS = layers_of(ROWS);

  // The position of each row's digit, and the rows in each layer, also at elaboration only
  /* verilator coverage_off */
  function automatic int position_of(input int row);
    int seen;
    seen = 0;
    for (int position = 0; position < 62; position++) begin
      if (PLUS[position] || MINUS[position]) begin
        if (seen == row) return position;
        seen++;
      end
    end
    return 0;
  endfunction

  function automatic int rows_in(input int layer);
    int rows;
    rows = ROWS;
    for (int step = 0; step < layer; step++) begin
      rows = rows_after(rows);
    end
    return rows;
  endfunction
  /* verilator coverage_on */

  if (RECIP_SHIFT == 0 || PRODUCT_W > PREFIX_W || PLUS - MINUS != RECIPROCAL
      || (longint'(1) << IN_W) / longint'(DIVISOR) >= (longint'(1) << OUT_W))
  begin : g_reciprocal_check
    $error("cq_codeword_div finds no exact reciprocal or its quotient is too wide");
  end

  // Rows of each layer of the carry-save sum, and the product
  logic [PRODUCT_W-1:0] rows[LAYERS+1][ROWS];
  // The quotient of the largest input fits OUT_W bits, so the product's top bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Multiply by the reciprocal
  // The divisor at rate shift s is DIVISOR x 2^s, and floor(x / (D x 2^s)) = floor((x >> s) / D),
  // so the caller drops the rate shift from the value, a stage ahead where it can. Each digit
  // gives a row, the value shifted to its position, inverted for a minus digit, and a last row
  // adds the one that each inverted row lacks, the sum being taken modulo 2^PRODUCT_W. Layers of
  // full adders turn each three rows into two, and one parallel-prefix sum adds the last two, so
  // no carry runs along a word until the end.
  always_comb begin
    rows = '{default: '0};
    for (int row = 0; row < DIGITS; row++) begin
      if (MINUS[position_of(row)]) begin
        rows[0][row] = ~(PRODUCT_W'(i_value) << position_of(row));
      end else begin
        rows[0][row] = PRODUCT_W'(i_value) << position_of(row);
      end
    end
    rows[0][DIGITS] = PRODUCT_W'(count_of(MINUS));
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int group = 0; group < ROWS; group++) begin
        if (3 * group + 2 < rows_in(layer)) begin
          rows[layer+1][2*group] = rows[layer][3*group] ^ rows[layer][3*group+1]
              ^ rows[layer][3*group+2];
          rows[layer+1][2*group+1] = ((rows[layer][3*group] & rows[layer][3*group+1])
              | (rows[layer][3*group] & rows[layer][3*group+2])
              | (rows[layer][3*group+1] & rows[layer][3*group+2])) << 1;
        end
      end
      for (int rest = 0; rest < 2; rest++) begin
        if (rest < rows_in(layer) % 3) begin
          rows[layer+1][2*(rows_in(layer)/3)+rest] = rows[layer][3*(rows_in(layer)/3)+rest];
        end
      end
    end
  end

  assign product = PRODUCT_W'(prefix_sum(
      PREFIX_W'(rows[LAYERS][0]), PREFIX_W'(rows[LAYERS][1]), 1'b0
  ));
  assign o_quotient = OUT_W'(product >> RECIP_SHIFT);

endmodule
