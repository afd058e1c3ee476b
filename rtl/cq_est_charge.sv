// Estimate pass ONU charge figures

module cq_est_charge
  import cq_pkg::*;
#(
    parameter  int VARIANT  = VARIANT_XGS,
    localparam int CHARGE_W = UNIT_W + 1
) (
    // ONU figures as looked up
    /* verilator lint_off UNUSEDSIGNAL */
    // The profile index is not needed for the charges
    input cq_onu_view_t i_view,
    /* verilator lint_on UNUSEDSIGNAL */

    // Charges in force
    output logic [CHARGE_W-1:0] o_open,
    output logic [ SHIFT_W-1:0] o_shift,
    output logic                o_fec,
    output logic                o_ploam,

    // ONU's modes of the computation
    output logic o_lowpower,
    output logic o_doze,
    output logic o_probe_frame
);

  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int PLOAM_BASE = ploamu_at(VARIANT, 0);

  logic [CHARGE_W-1:0] burst_start;

  // Take the rate shift only in the variant that has rates
  assign o_shift = (VARIANT == VARIANT_50G) ? i_view.shift : '0;

  // Charge an ONU that first holds records its gap and the FEC length of its PLOAMu
  // The PLOAMu fills less than one codeword, so it opens exactly one.
  always_comb begin
    burst_start = '0;
    if (i_view.ploam_request) begin
      burst_start = CHARGE_W'(PLOAM_BASE) << o_shift;
      if (i_view.fec) begin
        burst_start = burst_start + (CHARGE_W'(PARITY_BASE) << o_shift);
      end
    end
  end

  assign o_open = CHARGE_W'(i_view.gap) + burst_start;
  assign o_fec = i_view.fec;
  assign o_ploam = i_view.ploam_request;

  // Take the ONU's modes of the computation
  assign o_lowpower = i_view.lowpower;
  assign o_doze = i_view.doze;
  assign o_probe_frame = i_view.probe_frame;

endmodule
