// FEC lengths of a burst profile

module cq_fec_calc
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int WIDTH   = WORK_UNITS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Data units x, or the room R for the fit, and the ONU's profile
    input logic               i_valid,
    input logic [  WIDTH-1:0] i_units,
    input logic [SHIFT_W-1:0] i_shift,
    input logic               i_fec,

    // L(x), floor(x / K) x P and FIT(R), LATENCY clock cycles after the input
    output logic             o_valid,
    output logic [  WIDTH:0] o_length,
    output logic [WIDTH-1:0] o_parity,
    output logic [WIDTH-1:0] o_fit
);

  localparam int LATENCY = 3;
  localparam int DIV_SHIFT_W = (VARIANT == VARIANT_50G) ? SHIFT_W : 1;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int WORD_BASE = DATA_BASE + PARITY_BASE;
  localparam int DATA_Q_W = $clog2(((1 << WIDTH) - 1) / DATA_BASE + 1);
  localparam int DATA_R_W = $clog2(DATA_BASE) + (1 << DIV_SHIFT_W) - 1;
  localparam int WORD_Q_W = $clog2(((1 << WIDTH) - 1) / WORD_BASE + 1);
  localparam int WORD_R_W = $clog2(WORD_BASE) + (1 << DIV_SHIFT_W) - 1;
  localparam int WIDE_W = WIDTH + 1;

  // Input delay line beside the dividers
  logic [LATENCY-1:0] valid_r;
  logic [WIDTH-1:0] units_r[2];
  logic [SHIFT_W-1:0] shift_r[2];
  logic fec_r[2];
  logic [DIV_SHIFT_W-1:0] div_shift;

  // Divider results
  logic [DATA_Q_W-1:0] data_quotient;
  logic [DATA_R_W-1:0] data_remainder;
  logic [WORD_Q_W-1:0] word_quotient;
  logic [WORD_R_W-1:0] word_remainder;

  // Results
  logic [WIDE_W-1:0] parity_before;
  logic [WIDE_W-1:0] parity_all;
  logic [WIDE_W-1:0] fit_words;
  logic [WIDE_W-1:0] parity_unit;
  logic [WIDE_W-1:0] tail;
  logic [WIDE_W-1:0] length;
  logic [WIDE_W-1:0] fit;
  logic [WIDTH:0] length_r;
  logic [WIDTH-1:0] parity_r;
  logic [WIDTH-1:0] fit_r;

  // Divide by K and by K + P of the shift, the XGS-PON and GPON codewords having no shift
  assign div_shift = (VARIANT == VARIANT_50G) ? DIV_SHIFT_W'(i_shift) : '0;

  cq_fec_divmod #(
      .WIDTH  (WIDTH),
      .DIVISOR(DATA_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(2)
  ) u_data_div (
      .i_clk      (i_clk),
      .i_enable   (1'b1),
      .i_dividend (i_units),
      .i_shift    (div_shift),
      .o_quotient (data_quotient),
      .o_remainder(data_remainder)
  );

  cq_fec_divmod #(
      .WIDTH  (WIDTH),
      .DIVISOR(WORD_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(2)
  ) u_word_div (
      .i_clk      (i_clk),
      .i_enable   (1'b1),
      .i_dividend (i_units),
      .i_shift    (div_shift),
      .o_quotient (word_quotient),
      .o_remainder(word_remainder)
  );

  // Delay the input beside the dividers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    units_r[0] <= i_units;
    shift_r[0] <= (VARIANT == VARIANT_50G) ? i_shift : '0;
    fec_r[0]   <= i_fec;
    units_r[1] <= units_r[0];
    shift_r[1] <= shift_r[0];
    fec_r[1]   <= fec_r[0];
  end

  // Scale the codeword counts by the parity and data of the shift
  always_comb begin
    parity_unit = WIDE_W'(PARITY_BASE) << shift_r[1];
    parity_before = (WIDE_W'(data_quotient) * WIDE_W'(PARITY_BASE)) << shift_r[1];
    parity_all = parity_before + ((data_remainder != '0) ? parity_unit : '0);
    fit_words = (WIDE_W'(word_quotient) * WIDE_W'(DATA_BASE)) << shift_r[1];
    tail = (WIDE_W'(word_remainder) > parity_unit) ? WIDE_W'(word_remainder) - parity_unit : '0;
    length = WIDE_W'(units_r[1]) + parity_all;
    fit = fit_words + tail;
  end

  always_ff @(posedge i_clk) begin
    length_r <= fec_r[1] ? length : WIDE_W'(units_r[1]);
    parity_r <= fec_r[1] ? WIDTH'(parity_before) : '0;
    fit_r <= fec_r[1] ? WIDTH'(fit) : units_r[1];
  end

  assign o_valid  = valid_r[LATENCY-1];
  assign o_length = length_r;
  assign o_parity = parity_r;
  assign o_fit    = fit_r;

`ifndef SYNTHESIS
  // The fit never exceeds the room it was taken from
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> fit <= WIDE_W'(units_r[1]));
`endif

endmodule
