// Surplus round pipeline

module cq_round_pipe
  import cq_pkg::*;
#(
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    parameter int FEED_STAGE = 3,
    localparam int WRITE_STAGE = FEED_STAGE + SURPLUS_LATENCY,
    localparam int LIDX_W = $clog2(TCONTS_PER_PORT),
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int RECORDS_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issue and landed scratch entry, held while the allocator holds
    input  logic                     i_stall,
    input  logic                     i_issue,
    input  logic        [LIDX_W-1:0] i_issue_index,
    input  logic                     i_tier_be,
    output logic                     o_consume,
    input  cq_scratch_t              i_scratch,

    // Surplus allocator
    output logic                        o_alloc_valid,
    output logic        [  LOCAL_W-1:0] o_alloc_index,
    output logic                        o_alloc_active,
    output logic        [ WEIGHT_W-1:0] o_alloc_weight,
    output logic        [   UNIT_W-1:0] o_alloc_residual,
    output logic signed [DEFICIT_W-1:0] o_alloc_deficit,
    output logic        [   UNIT_W-1:0] o_alloc_grant,
    output logic        [RECORDS_W-1:0] o_alloc_records,
    output logic        [   OIDX_W-1:0] o_alloc_onu,
    output logic        [     UNIT_W:0] o_alloc_charge,
    output logic                        o_alloc_fec,
    output logic        [  SHIFT_W-1:0] o_alloc_shift,
    output logic                        o_alloc_ploam,
    input  logic                        i_alloc_valid,
    input  logic        [  LOCAL_W-1:0] i_alloc_index,
    input  logic        [   UNIT_W-1:0] i_alloc_given,
    input  logic        [   UNIT_W-1:0] i_alloc_grant,
    input  logic        [RECORDS_W-1:0] i_alloc_records,
    input  logic        [   UNIT_W-1:0] i_alloc_residual,
    input  logic signed [DEFICIT_W-1:0] i_alloc_deficit,

    // Write-back
    output logic                     o_wb,
    output logic        [LIDX_W-1:0] o_wb_index,
    output cq_scratch_t              o_scratch,

    // Surplus takings, to the packer
    output logic                 o_acc_valid,
    output logic [   OIDX_W-1:0] o_acc_onu,
    output logic [   UNIT_W-1:0] o_acc_units,
    output logic [RECORDS_W-1:0] o_acc_records
);

  if (WRITE_STAGE % 2 == 0) begin : g_stage_check
    $error("cq_round_pipe write-back distance must be odd");
  end

  // Pipeline, held only by the allocator, because rounds share no RAM with software slots
  logic valid_r[1:WRITE_STAGE];
  logic [LIDX_W-1:0] index_r[1:WRITE_STAGE];
  cq_scratch_t entry_r[FEED_STAGE+1:WRITE_STAGE];
  cq_scratch_t last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
        valid_r[stage] <= 1'b0;
      end
    end else if (!i_stall) begin
      valid_r[1] <= i_issue;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      index_r[1] <= i_issue_index;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        index_r[stage] <= index_r[stage-1];
      end
      entry_r[FEED_STAGE+1] <= i_scratch;
      for (int stage = FEED_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
        entry_r[stage] <= entry_r[stage-1];
      end
    end
  end

  // Feed the tier's figures to the allocator
  assign o_consume = valid_r[FEED_STAGE] & ~i_stall;
  assign o_alloc_valid = valid_r[FEED_STAGE];
  assign o_alloc_index = LOCAL_W'(index_r[FEED_STAGE]);
  assign o_alloc_active = i_scratch.active;
  assign o_alloc_weight = i_scratch.weight;
  assign o_alloc_residual = i_tier_be ? i_scratch.residual_be : i_scratch.residual_na;
  assign o_alloc_deficit = i_tier_be ? i_scratch.deficit_be : i_scratch.deficit_na;
  assign o_alloc_grant = i_scratch.grant;
  assign o_alloc_records = i_scratch.records;
  assign o_alloc_onu = OIDX_W'(i_scratch.onu);
  assign o_alloc_charge = i_scratch.charge;
  assign o_alloc_fec = i_scratch.fec;
  assign o_alloc_shift = i_scratch.shift;
  assign o_alloc_ploam = i_scratch.ploam;

  // Write the round's results back
  assign last = entry_r[WRITE_STAGE];
  assign o_wb = valid_r[WRITE_STAGE] & ~i_stall;
  assign o_wb_index = index_r[WRITE_STAGE];

  always_comb begin
    o_scratch = last;
    o_scratch.grant = i_alloc_grant;
    o_scratch.records = i_alloc_records;
    if (i_tier_be) begin
      o_scratch.residual_be = i_alloc_residual;
      o_scratch.deficit_be = i_alloc_deficit;
      o_scratch.given_be = last.given_be + i_alloc_given;
    end else begin
      o_scratch.residual_na = i_alloc_residual;
      o_scratch.deficit_na = i_alloc_deficit;
      o_scratch.given_na = last.given_na + i_alloc_given;
    end
  end

  // Add what the round gave to the ONU's burst
  assign o_acc_valid = o_wb & ((i_alloc_given != '0) | (i_alloc_records != last.records));
  assign o_acc_onu = OIDX_W'(last.onu);
  assign o_acc_units = i_alloc_given;
  assign o_acc_records = i_alloc_records - last.records;

`ifndef SYNTHESIS
  // Nothing is issued while the allocator holds
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stall |-> !i_issue);

  // The allocator keeps its fixed latency in the clock cycles it advances
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid == valid_r[WRITE_STAGE]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> i_alloc_index == LOCAL_W'(index_r[WRITE_STAGE]));

  // Records never fall and the surplus given stays inside the grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb |-> i_alloc_records >= last.records);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb |-> (UNIT_W + 1)'(o_scratch.given_na) + (UNIT_W + 1)'(o_scratch.given_be)
      <= (UNIT_W + 1)'(o_scratch.grant));
`endif

endmodule
