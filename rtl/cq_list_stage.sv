// List write stage and figures

module cq_list_stage
  import cq_pkg::*;
#(
    parameter int TOTAL_W  = 24,
    parameter int FIGURE_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Packer
    input logic                      i_comp_start,
    input logic                      i_rec_valid,
    input logic       [  SLOT_W-1:0] i_rec_slot,
    input cq_record_t                i_rec,
    input logic                      i_layout_done,
    input logic       [ COUNT_W-1:0] i_deferred,
    input logic       [ TOTAL_W-1:0] i_gap_total,
    input logic       [FIGURE_W-1:0] i_capacity_base,

    // List writes and figures
    output logic                      o_wr_en,
    output logic       [  SLOT_W-1:0] o_wr_slot,
    output cq_record_t                o_wr_data,
    output logic       [ COUNT_W-1:0] o_count,
    output logic       [ COUNT_W-1:0] o_deferred,
    output logic       [FIGURE_W-1:0] o_capacity
);

  logic list_wr_en_r;
  logic [SLOT_W-1:0] list_wr_slot_r;
  cq_record_t list_wr_data_r;
  logic [COUNT_W-1:0] written_r;
  logic [COUNT_W-1:0] deferred_r;
  logic [FIGURE_W-1:0] capacity_r;

  // Pass records to the list buffer and count them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_wr_en_r <= 1'b0;
      written_r <= '0;
      deferred_r <= '0;
      capacity_r <= '0;
    end else begin
      list_wr_en_r <= i_rec_valid;
      if (i_comp_start) begin
        written_r <= '0;
      end else if (list_wr_en_r) begin
        written_r <= written_r + 1'b1;
      end
      if (i_layout_done) begin
        deferred_r <= i_deferred;
        capacity_r <= i_capacity_base - FIGURE_W'(i_gap_total);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    list_wr_slot_r <= i_rec_slot;
    list_wr_data_r <= i_rec;
  end

  assign o_wr_en = list_wr_en_r;
  assign o_wr_slot = list_wr_slot_r;
  assign o_wr_data = list_wr_data_r;
  assign o_count = written_r;
  assign o_deferred = deferred_r;
  assign o_capacity = capacity_r;

`ifndef SYNTHESIS
  // Count from zero in every computation, one per record written
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_start |=> written_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_comp_start && !list_wr_en_r |=> $stable(
      written_r
  ));
`endif

endmodule
