// Alloc-ID bucket hashes

module cq_alloc_hash #(
    parameter int ID_W = 14,
    parameter int BUCKET_W = 8
) (
    input  logic [    ID_W-1:0] i_alloc_id,
    output logic [BUCKET_W-1:0] o_bucket0,
    output logic [BUCKET_W-1:0] o_bucket1
);

  localparam int SHIFT0 = ID_W / 2;
  localparam int SHIFT1 = 2 * ID_W / 3;

  logic [ID_W-1:0] folded0;
  logic [ID_W-1:0] folded1;
  // The low product bits only feed the carries
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ID_W-1:0] product0;
  logic [ID_W-1:0] product1;
  /* verilator lint_on UNUSEDSIGNAL */

  if (BUCKET_W > ID_W || BUCKET_W < 1) begin : g_width_check
    $error("cq_alloc_hash needs BUCKET_W between 1 and ID_W");
  end

  // Fold the upper bits into the lower
  assign folded0   = i_alloc_id ^ (i_alloc_id >> SHIFT0);
  assign folded1   = i_alloc_id ^ (i_alloc_id >> SHIFT1);

  // Multiply by sparse odd constants 0x225 and 0x489
  assign product0  = folded0 + (folded0 << 2) + (folded0 << 5) + (folded0 << 9);
  assign product1  = folded1 + (folded1 << 3) + (folded1 << 7) + (folded1 << 10);

  // Take the upper bits of each product
  assign o_bucket0 = product0[ID_W-1-:BUCKET_W];
  assign o_bucket1 = product1[ID_W-1-:BUCKET_W];

endmodule
