// FEC arithmetic harness

module cq_fec_calc_harness
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int WIDTH   = UNIT_W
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
  localparam int SUM_W = WORK_UNITS_W;
  localparam int BURST_W = 18;
  localparam int FILL_W = FEC_REM_W + 2;
  localparam int DIV_SHIFT_W = (VARIANT == VARIANT_50G) ? SHIFT_W : 1;
  localparam int GRANT_SHIFT_W = 1;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int WORD_BASE = DATA_BASE + PARITY_BASE;
  localparam int DATA_Q_W = $clog2(((1 << UNIT_W) - 1) / DATA_BASE + 1);
  localparam int DATA_R_W = $clog2(DATA_BASE) + (1 << DIV_SHIFT_W) - 1;
  localparam int GRANT_R_W = $clog2(DATA_BASE) + (1 << GRANT_SHIFT_W) - 1;
  localparam int WORD_Q_W = $clog2(((1 << UNIT_W) - 1) / WORD_BASE + 1);
  localparam int WORD_R_W = $clog2(WORD_BASE) + (1 << DIV_SHIFT_W) - 1;

  // Input delay line beside the dividers
  logic [LATENCY-1:0] valid_r;
  logic [WIDTH-1:0] units_r[2];
  logic [SHIFT_W-1:0] shift_r[2];
  logic fec_r[2];
  logic [DIV_SHIFT_W-1:0] data_div_shift;
  logic [DIV_SHIFT_W-1:0] word_div_shift;

  // Divider results
  logic [DATA_Q_W-1:0] data_words;
  logic [DATA_R_W-1:0] data_fill;
  logic [DATA_Q_W-1:0] grant_words_base;
  logic [GRANT_R_W-1:0] grant_fill_base;
  logic [WORD_Q_W-1:0] word_count;
  logic [WORD_R_W-1:0] word_rest;

  // Burst length
  logic [BURST_W-1:0] length_parity;
  logic [BURST_W-1:0] length;

  // Parity of the completed codewords
  logic [SHIFT_W-1:0] entry_shift;
  logic [UNIT_W-1:0] entry_data;
  logic [UNIT_W-1:0] entry_parity;
  logic [DATA_Q_W-1:0] grant_words;
  logic [FILL_W-1:0] grant_fill;
  logic [1:0] fill_carry;
  logic [SUM_W-1:0] carry_parity;
  logic [SUM_W-1:0] parity_passed;

  // Fit of a room
  logic [UNIT_W-1:0] fit_parity;
  logic [SUM_W-1:0] fit;

  // Results
  logic [WIDTH:0] length_r;
  logic [WIDTH-1:0] parity_r;
  logic [WIDTH-1:0] fit_r;

  // The packer's dividers are 16 bits wide, so the harness is too.
  if (WIDTH != UNIT_W) begin : g_check
    $error("cq_fec_calc_harness needs WIDTH = UNIT_W, the width of the packer's dividers");
  end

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

  // Copy cq_burst_layout's u_data_div, cq_burst_trim's u_word_div and cq_burst_place's u_grant_div
  // The layout's divider registers its product and its correction, so it takes the input.
  assign data_div_shift = (VARIANT == VARIANT_50G) ? DIV_SHIFT_W'(i_shift) : '0;
  assign word_div_shift = (VARIANT == VARIANT_50G) ? DIV_SHIFT_W'(i_shift) : '0;

  cq_fec_divmod #(
      .WIDTH  (UNIT_W),
      .DIVISOR(DATA_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(2)
  ) u_data_div (
      .i_clk      (i_clk),
      .i_enable   (1'b1),
      .i_dividend (i_units),
      .i_shift    (data_div_shift),
      .o_quotient (data_words),
      .o_remainder(data_fill)
  );

  cq_fec_divmod #(
      .WIDTH  (UNIT_W),
      .DIVISOR(DATA_BASE),
      .SHIFT_W(GRANT_SHIFT_W),
      .LATENCY(1)
  ) u_grant_div (
      .i_clk      (i_clk),
      .i_enable   (valid_r[0]),
      .i_dividend (units_r[0]),
      .i_shift    (1'b0),
      .o_quotient (grant_words_base),
      .o_remainder(grant_fill_base)
  );

  cq_fec_divmod #(
      .WIDTH  (UNIT_W),
      .DIVISOR(WORD_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(2)
  ) u_word_div (
      .i_clk      (i_clk),
      .i_enable   (1'b1),
      .i_dividend (i_units),
      .i_shift    (word_div_shift),
      .o_quotient (word_count),
      .o_remainder(word_rest)
  );

  // Add the parity as fig_parity and fig_burst of cq_burst_layout
  always_comb begin
    length_parity = '0;
    if (fec_r[1]) begin
      length_parity = BURST_W'(((BURST_W'(data_words) + BURST_W'(data_fill != '0)) *
          BURST_W'(PARITY_BASE)) << shift_r[1]);
    end
    length = BURST_W'(units_r[1]) + length_parity;
  end

  // Count the codewords as the reach and carry parity of cq_burst_place, from an empty codeword
  always_comb begin
    entry_shift  = shift_r[1];
    entry_data   = UNIT_W'(DATA_BASE) << entry_shift;
    entry_parity = UNIT_W'(PARITY_BASE) << entry_shift;
    grant_words  = grant_words_base >> entry_shift;
    grant_fill   = FILL_W'(grant_fill_base);
    for (int bit_index = 0; bit_index < SHIFT_W; bit_index++) begin
      if ((bit_index < int'(entry_shift)) && grant_words_base[bit_index]) begin
        grant_fill += FILL_W'(DATA_BASE << bit_index);
      end
    end
    fill_carry = {1'b0, grant_fill >= FILL_W'(entry_data)} +
        {1'b0, grant_fill >= (FILL_W'(entry_data) << 1)};
    carry_parity = (fill_carry == 2'd2) ? SUM_W'(entry_parity) << 1 :
        ((fill_carry == 2'd1) ? SUM_W'(entry_parity) : '0);
    parity_passed = fec_r[1] ? SUM_W'(SUM_W'(grant_words) * (SUM_W'(PARITY_BASE) << entry_shift)) +
        carry_parity : '0;
  end

  // Fit the room as trim_fit of cq_burst_trim
  always_comb begin
    fit_parity = UNIT_W'(PARITY_BASE) << shift_r[1];
    fit = SUM_W'((SUM_W'(word_count) * SUM_W'(DATA_BASE)) << shift_r[1]);
    if (UNIT_W'(word_rest) > fit_parity) begin
      fit += SUM_W'(word_rest) - SUM_W'(fit_parity);
    end
  end

  always_ff @(posedge i_clk) begin
    length_r <= (WIDTH + 1)'(length);
    parity_r <= WIDTH'(parity_passed);
    fit_r <= fec_r[1] ? WIDTH'(fit) : units_r[1];
  end

  assign o_valid  = valid_r[LATENCY-1];
  assign o_length = length_r;
  assign o_parity = parity_r;
  assign o_fit    = fit_r;

`ifndef SYNTHESIS
  // The fit never exceeds the room it was taken from
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> fit <= SUM_W'(units_r[1]));
`endif

endmodule
