// Burst overhead of one guaranteed ONU

module cq_sla_charge
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONU_SUM_W = 27,
    parameter int TAG_W = 8,
    parameter int CHARGE_W = 19
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_valid,
    input logic [    TAG_W-1:0] i_tag,
    input logic [ONU_SUM_W-1:0] i_sum,
    input logic [   UNIT_W-1:0] i_gap,
    input logic [  SHIFT_W-1:0] i_shift,
    input logic                 i_fec,

    output logic                o_valid,
    output logic [   TAG_W-1:0] o_tag,
    output logic [CHARGE_W-1:0] o_charge
);

  // Codeword of the variant at rate shift 0; both figures scale with 2^s, so their ratio does not
  localparam int K0 = fec_data(VARIANT, 0);
  localparam int P0 = fec_parity(VARIANT, 0);

  // A sum at the clamp already charges more than any capacity, so larger sums are cut to it
  localparam int CLAMP_W = 20;
  localparam logic [CLAMP_W-1:0] CLAMP = '1;
  localparam int Y_W = CLAMP_W + 1;

  // Reciprocal of K0 scaled by P0; the product is at most one below the true quotient
  localparam int RECIP_SHIFT = Y_W;
  localparam longint RECIP = ((longint'(1) << RECIP_SHIFT) * P0) / longint'(K0);
  localparam int RECIPROCAL_W = $clog2(RECIP + 1);
  localparam int PRODUCT_W = Y_W + RECIPROCAL_W;
  localparam int QUOTIENT_W = PRODUCT_W - RECIP_SHIFT;
  localparam int X_W = Y_W + $clog2(P0 + 1);
  localparam int BASE_W = UNIT_W + 2;

  // The product is taken in two halves of the reciprocal, added in the next clock cycle
  localparam int RECIP_LOW_W = RECIPROCAL_W / 2;
  localparam int RECIP_HIGH_W = RECIPROCAL_W - RECIP_LOW_W;
  localparam int LOW_W = Y_W + RECIP_LOW_W;
  localparam int HIGH_W = Y_W + RECIP_HIGH_W;

  localparam logic [X_W-1:0] K0_X = X_W'(K0);
  localparam logic [X_W-1:0] P0_X = X_W'(P0);
  localparam logic [LOW_W-1:0] RECIP_LOW = LOW_W'(RECIP % (longint'(1) << RECIP_LOW_W));
  localparam logic [HIGH_W-1:0] RECIP_HIGH = HIGH_W'(RECIP >> RECIP_LOW_W);

  // PLOAMu and parity per rate shift
  localparam logic [7:0] PLOAMU_S0 = 8'(ploamu_at(VARIANT, 0));
  localparam logic [7:0] PLOAMU_S1 = 8'(ploamu_at(VARIANT, 1));
  localparam logic [7:0] PLOAMU_S2 = 8'(ploamu_at(VARIANT, 2));
  localparam logic [7:0] PLOAMU_S3 = 8'(ploamu_at(VARIANT, 3));
  localparam logic [7:0] PARITY_S0 = 8'(fec_parity(VARIANT, 0));
  localparam logic [7:0] PARITY_S1 = 8'(fec_parity(VARIANT, 1));
  localparam logic [7:0] PARITY_S2 = 8'(fec_parity(VARIANT, 2));
  localparam logic [7:0] PARITY_S3 = 8'(fec_parity(VARIANT, 3));

  logic [7:0] ploamu;
  logic [7:0] parity;
  logic [CLAMP_W-1:0] clamped;

  // Stage B: clamped sum plus PLOAMu
  logic b_valid_r;
  logic [TAG_W-1:0] b_tag_r;
  logic b_guaranteed_r;
  logic b_fec_r;
  logic [Y_W-1:0] b_y_r;
  logic [BASE_W-1:0] b_base_r;

  // Stage C: products of the two halves of the reciprocal, and the numerator
  logic c_valid_r;
  logic [TAG_W-1:0] c_tag_r;
  logic c_guaranteed_r;
  logic c_fec_r;
  logic [LOW_W-1:0] c_low_r;
  logic [HIGH_W-1:0] c_high_r;
  logic [X_W-1:0] c_x_r;
  logic [BASE_W-1:0] c_base_r;
  // The bits below the shift are the dropped fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage D: estimated quotient
  logic d_valid_r;
  logic [TAG_W-1:0] d_tag_r;
  logic d_guaranteed_r;
  logic d_fec_r;
  logic [QUOTIENT_W-1:0] d_quotient_r;
  logic [X_W-1:0] d_x_r;
  logic [BASE_W-1:0] d_base_r;

  // Stage E: remainder of the estimate
  logic e_valid_r;
  logic [TAG_W-1:0] e_tag_r;
  logic e_guaranteed_r;
  logic e_fec_r;
  logic [QUOTIENT_W-1:0] e_quotient_r;
  logic [X_W-1:0] e_remainder_r;
  logic [BASE_W-1:0] e_base_r;
  logic [1:0] round_up;
  logic [CHARGE_W-1:0] fec_charge;

  // Largest charge, at the clamp with the largest gap, PLOAMu and parity
  localparam longint Y_MAX = longint'(CLAMP) + longint'(PLOAMU_S3);
  localparam longint CHARGE_MAX = 65535 + longint'(PLOAMU_S3) + longint'(PARITY_S3) +
      (Y_MAX * P0 + longint'(K0) - 1) / longint'(K0);

  if (ONU_SUM_W < CLAMP_W || CHARGE_MAX >= (longint'(1) << CHARGE_W)) begin : g_width_check
    $error("cq_sla_charge widths do not hold the largest charge");
  end

  // Look up the figures of the rate shift
  always_comb begin
    case (i_shift)
      2'd1: begin
        ploamu = PLOAMU_S1;
        parity = PARITY_S1;
      end
      2'd2: begin
        ploamu = PLOAMU_S2;
        parity = PARITY_S2;
      end
      2'd3: begin
        ploamu = PLOAMU_S3;
        parity = PARITY_S3;
      end
      default: begin
        ploamu = PLOAMU_S0;
        parity = PARITY_S0;
      end
    endcase
  end

  assign clamped = (i_sum > ONU_SUM_W'(CLAMP)) ? CLAMP : i_sum[CLAMP_W-1:0];

  // Add the PLOAMu, and the gap with the parity of the shortened last codeword
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    b_tag_r <= i_tag;
    b_guaranteed_r <= i_sum != '0;
    b_fec_r <= i_fec;
    b_y_r <= Y_W'(clamped) + Y_W'(ploamu);
    b_base_r <= BASE_W'(i_gap) + BASE_W'(ploamu) + (i_fec ? BASE_W'(parity) : '0);
  end

  // Multiply by the two halves of the reciprocal
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_tag_r <= b_tag_r;
    c_guaranteed_r <= b_guaranteed_r;
    c_fec_r <= b_fec_r;
    c_low_r <= LOW_W'(b_y_r) * RECIP_LOW;
    c_high_r <= HIGH_W'(b_y_r) * RECIP_HIGH;
    c_x_r <= X_W'(b_y_r) * P0_X;
    c_base_r <= b_base_r;
  end

  // Estimate the codewords from the sum of the halves
  assign product = (PRODUCT_W'(c_high_r) << RECIP_LOW_W) + PRODUCT_W'(c_low_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d_tag_r <= c_tag_r;
    d_guaranteed_r <= c_guaranteed_r;
    d_fec_r <= c_fec_r;
    d_quotient_r <= product[RECIP_SHIFT+:QUOTIENT_W];
    d_x_r <= c_x_r;
    d_base_r <= c_base_r;
  end

  // Take the remainder left by the estimate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e_tag_r <= d_tag_r;
    e_guaranteed_r <= d_guaranteed_r;
    e_fec_r <= d_fec_r;
    e_quotient_r <= d_quotient_r;
    e_remainder_r <= d_x_r - X_W'(d_quotient_r) * K0_X;
    e_base_r <= d_base_r;
  end

  // Round the codewords up from the remainder, which lies below 2 x K0
  always_comb begin
    round_up = 2'd1;
    if (e_remainder_r == '0) begin
      round_up = 2'd0;
    end else if (e_remainder_r > K0_X) begin
      round_up = 2'd2;
    end
  end

  assign fec_charge = CHARGE_W'(e_quotient_r) + CHARGE_W'(round_up);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= e_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag <= e_tag_r;
    o_charge <= '0;
    if (e_guaranteed_r) begin
      o_charge <= CHARGE_W'(e_base_r) + (e_fec_r ? fec_charge : '0);
    end
  end

`ifndef SYNTHESIS
  // The estimate is at most one codeword short
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_valid_r |-> e_remainder_r < 2 * K0_X);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_sum, i_shift, i_fec}
  ));
`endif

endmodule
