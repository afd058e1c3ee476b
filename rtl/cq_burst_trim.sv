// Burst packer trim with FEC

module cq_burst_trim
  import cq_pkg::*;
#(
    parameter  int VARIANT = VARIANT_XGS,
    localparam int SUM_W   = WORK_UNITS_W
) (
    input logic i_clk,

    // Room after the gap and rate shift of a burst with FEC that is trimmed
    input logic               i_trim,
    input logic [ UNIT_W-1:0] i_room,
    input logic [SHIFT_W-1:0] i_shift,

    // Data limit of the burst, ready four clock cycles after i_trim
    output logic [SUM_W-1:0] o_fit
);

  localparam int DIV_SHIFT_W = (VARIANT == VARIANT_50G) ? SHIFT_W : 1;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int WORD_BASE = DATA_BASE + PARITY_BASE;
  localparam int WORD_Q_W = $clog2(((1 << UNIT_W) - 1) / WORD_BASE + 1);
  localparam int WORD_R_W = $clog2(WORD_BASE) + (1 << DIV_SHIFT_W) - 1;

  logic [UNIT_W-1:0] trim_room_r;
  logic [SHIFT_W-1:0] trim_shift_r;
  logic [DIV_SHIFT_W-1:0] trim_div_shift;
  logic [WORD_Q_W-1:0] trim_words;
  logic [WORD_R_W-1:0] trim_rest;
  logic [UNIT_W-1:0] trim_parity;
  logic [SUM_W-1:0] trim_fit;
  logic [SUM_W-1:0] trim_fit_r;

  // Fit the data of the room
  // The room R holds n = floor(R / (K + P)) whole codewords and m units more, and the data
  // limit is n x K + max(m - P, 0).
  always_ff @(posedge i_clk) begin
    if (i_trim) begin
      trim_room_r  <= i_room;
      trim_shift_r <= i_shift;
    end
  end

  assign trim_div_shift = DIV_SHIFT_W'(trim_shift_r);

  cq_fec_divmod #(
      .WIDTH  (UNIT_W),
      .DIVISOR(WORD_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(2)
  ) u_word_div (
      .i_clk      (i_clk),
      .i_enable   (1'b1),
      .i_dividend (trim_room_r),
      .i_shift    (trim_div_shift),
      .o_quotient (trim_words),
      .o_remainder(trim_rest)
  );

  always_comb begin
    trim_parity = UNIT_W'(PARITY_BASE) << trim_shift_r;
    trim_fit = SUM_W'((SUM_W'(trim_words) * SUM_W'(DATA_BASE)) << trim_shift_r);
    if (UNIT_W'(trim_rest) > trim_parity) begin
      trim_fit += SUM_W'(trim_rest) - SUM_W'(trim_parity);
    end
  end

  always_ff @(posedge i_clk) begin
    trim_fit_r <= trim_fit;
  end

  assign o_fit = trim_fit_r;

endmodule
