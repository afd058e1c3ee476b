// Burst packer accumulate

module cq_packer_acc
  import cq_pkg::*;
#(
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Accumulate
    input logic              i_acc_valid,
    input logic [OIDX_W-1:0] i_acc_onu,
    input logic [UNIT_W-1:0] i_acc_units,
    input logic [       1:0] i_acc_records,
    input logic              i_acc_surplus,

    // Work table read of the ONU, in the clock cycle after i_acc_valid
    output logic                        o_read,
    output logic           [OIDX_W-1:0] o_read_onu,
    // Only the sums of the entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cq_work_entry_t              i_work_read,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_work_holds,

    // Work table write of the sums, a clock cycle after the read
    output logic                        o_write,
    output logic           [OIDX_W-1:0] o_write_onu,
    output cq_work_entry_t              o_write_entry
);

  localparam int SUM_W = WORK_UNITS_W;

  // Accumulate read stage
  logic acc_valid_r;
  logic [OIDX_W-1:0] acc_onu_r;
  logic [UNIT_W-1:0] acc_units_r;
  logic [1:0] acc_records_r;
  logic acc_forward;
  logic [SUM_W-1:0] acc_base_units;
  logic [COUNT_W-1:0] acc_base_records;

  // Accumulate add stage
  logic add_valid_r;
  logic [OIDX_W-1:0] add_onu_r;
  logic [UNIT_W-1:0] add_units_r;
  logic [1:0] add_records_r;
  logic [SUM_W-1:0] add_base_units_r;
  logic [COUNT_W-1:0] add_base_records_r;
  logic [SUM_W:0] acc_units_sum;
  logic [COUNT_W:0] acc_records_sum;
  cq_work_entry_t acc_entry;

  // Register accumulate inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else begin
      acc_valid_r <= i_acc_valid && ((i_acc_records != '0) || i_acc_surplus);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_acc_valid) begin
      acc_onu_r <= i_acc_onu;
      acc_units_r <= i_acc_units;
      acc_records_r <= i_acc_records;
    end
  end

  // Read the ONU's sums, or take them from the add stage when it holds the same ONU
  // The add stage writes the table at the end of this clock cycle, so the read here is one
  // accumulation behind for that ONU.
  assign acc_forward = add_valid_r && (add_onu_r == acc_onu_r);

  always_comb begin
    if (acc_forward) begin
      acc_base_units   = acc_entry.units_cursor;
      acc_base_records = acc_entry.records_slot;
    end else begin
      acc_base_units   = i_work_holds ? i_work_read.units_cursor : '0;
      acc_base_records = i_work_holds ? i_work_read.records_slot : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= acc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_valid_r) begin
      add_onu_r <= acc_onu_r;
      add_units_r <= acc_units_r;
      add_records_r <= acc_records_r;
      add_base_units_r <= acc_base_units;
      add_base_records_r <= acc_base_records;
    end
  end

  // Add into the ONU with saturation
  always_comb begin
    acc_units_sum = {1'b0, add_base_units_r} + (SUM_W + 1)'(add_units_r);
    acc_records_sum = {1'b0, add_base_records_r} + (COUNT_W + 1)'(add_records_r);
    acc_entry = '0;
    acc_entry.units_cursor = acc_units_sum[SUM_W] ? '1 : acc_units_sum[SUM_W-1:0];
    acc_entry.records_slot = acc_records_sum[COUNT_W] ? '1 : acc_records_sum[COUNT_W-1:0];
  end

  assign o_read = acc_valid_r;
  assign o_read_onu = acc_onu_r;
  assign o_write = add_valid_r;
  assign o_write_onu = add_onu_r;
  assign o_write_entry = acc_entry;

`ifndef SYNTHESIS
  // Surplus units without records go to an ONU that holds records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_valid_r && (acc_records_r == '0) |-> i_work_holds);
`endif

endmodule
