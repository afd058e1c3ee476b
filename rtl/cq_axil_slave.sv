// AXI4-Lite endpoint

module cq_axil_slave #(
    parameter  int ADDR_W = 12,
    parameter  int DATA_W = 32,
    localparam int STRB_W = DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite
    input  logic [ADDR_W-1:0] i_axi_awaddr,
    input  logic              i_axi_awvalid,
    output logic              o_axi_awready,
    input  logic [DATA_W-1:0] i_axi_wdata,
    input  logic [STRB_W-1:0] i_axi_wstrb,
    input  logic              i_axi_wvalid,
    output logic              o_axi_wready,
    output logic [       1:0] o_axi_bresp,
    output logic              o_axi_bvalid,
    input  logic              i_axi_bready,
    input  logic [ADDR_W-1:0] i_axi_araddr,
    input  logic              i_axi_arvalid,
    output logic              o_axi_arready,
    output logic [DATA_W-1:0] o_axi_rdata,
    output logic [       1:0] o_axi_rresp,
    output logic              o_axi_rvalid,
    input  logic              i_axi_rready,

    // Register requests
    output logic              o_write_valid,
    output logic [ADDR_W-1:0] o_write_addr,
    output logic [DATA_W-1:0] o_write_data,
    output logic [STRB_W-1:0] o_write_strb,
    input  logic              i_write_error,
    output logic              o_read_valid,
    output logic [ADDR_W-1:0] o_read_addr,
    input  logic [DATA_W-1:0] i_read_data,
    input  logic              i_read_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Write channel
  logic aw_held_r;
  logic [ADDR_W-1:0] aw_addr_r;
  logic w_held_r;
  logic [DATA_W-1:0] w_data_r;
  logic [STRB_W-1:0] w_strb_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic aw_take;
  logic w_take;
  logic write_go;

  // Read channel
  logic read_busy_r;
  logic read_stage_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic rvalid_r;
  logic [1:0] rresp_r;
  logic [DATA_W-1:0] rdata_r;
  logic ar_take;

  // Accept address and data in either order, then answer
  assign o_axi_awready = i_rst_n & ~aw_held_r & ~bvalid_r;
  assign o_axi_wready = i_rst_n & ~w_held_r & ~bvalid_r;
  assign aw_take = i_axi_awvalid & o_axi_awready;
  assign w_take = i_axi_wvalid & o_axi_wready;
  assign write_go = (aw_held_r | aw_take) & (w_held_r | w_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      aw_addr_r <= '0;
      w_held_r  <= 1'b0;
      w_data_r  <= '0;
      w_strb_r  <= '0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (write_go) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        bvalid_r  <= 1'b1;
        bresp_r   <= i_write_error ? RESP_SLVERR : RESP_OKAY;
      end else begin
        if (aw_take) begin
          aw_held_r <= 1'b1;
          aw_addr_r <= i_axi_awaddr;
        end
        if (w_take) begin
          w_held_r <= 1'b1;
          w_data_r <= i_axi_wdata;
          w_strb_r <= i_axi_wstrb;
        end
        if (bvalid_r && i_axi_bready) begin
          bvalid_r <= 1'b0;
        end
      end
    end
  end

  assign o_axi_bvalid = bvalid_r;
  assign o_axi_bresp = bresp_r;

  // Pass the write on in the clock cycle both halves are present
  assign o_write_valid = write_go;
  assign o_write_addr = aw_held_r ? aw_addr_r : i_axi_awaddr;
  assign o_write_data = w_held_r ? w_data_r : i_axi_wdata;
  assign o_write_strb = w_held_r ? w_strb_r : i_axi_wstrb;

  // Take one read, answer two clock cycles later
  assign o_axi_arready = i_rst_n & ~read_busy_r;
  assign ar_take = i_axi_arvalid & o_axi_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_busy_r <= 1'b0;
      read_stage_r <= 1'b0;
      ar_addr_r <= '0;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else begin
      if (ar_take) begin
        read_busy_r <= 1'b1;
        read_stage_r <= 1'b1;
        ar_addr_r <= i_axi_araddr;
      end
      if (read_stage_r) begin
        read_stage_r <= 1'b0;
        rvalid_r <= 1'b1;
        rresp_r <= i_read_error ? RESP_SLVERR : RESP_OKAY;
        rdata_r <= i_read_error ? '0 : i_read_data;
      end
      if (rvalid_r && i_axi_rready) begin
        rvalid_r <= 1'b0;
        read_busy_r <= 1'b0;
      end
    end
  end

  assign o_axi_rvalid = rvalid_r;
  assign o_axi_rresp  = rresp_r;
  assign o_axi_rdata  = rdata_r;

  // Sample the read one clock cycle after the address is taken
  assign o_read_valid = read_stage_r;
  assign o_read_addr  = ar_addr_r;

`ifndef SYNTHESIS
  // Readies low in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awready && !o_axi_wready && !o_axi_arready);

  // Responses held and stable until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_bvalid && !i_axi_bready |=> o_axi_bvalid && $stable(
      o_axi_bresp
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_rvalid && !i_axi_rready |=> o_axi_rvalid && $stable(
      o_axi_rresp
  ) && $stable(
      o_axi_rdata
  ));

  // Requests held and stable until accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_awvalid && !o_axi_awready |=> i_axi_awvalid && $stable(
      i_axi_awaddr
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_wvalid && !o_axi_wready |=> i_axi_wvalid && $stable(
      i_axi_wdata
  ) && $stable(
      i_axi_wstrb
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_arvalid && !o_axi_arready |=> i_axi_arvalid && $stable(
      i_axi_araddr
  ));

  // One write and one read at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_bvalid |-> !o_axi_awready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_rvalid |-> !o_axi_arready);

  // Every register request is answered in the next clock cycle, and never repeated there
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write_valid |=> o_axi_bvalid && !o_write_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_valid |=> o_axi_rvalid && !o_read_valid);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_axi_awvalid, i_axi_wvalid, i_axi_bready, i_axi_arvalid, i_axi_rready}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write_valid |-> !$isunknown(
      i_write_error
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_valid |-> !$isunknown(
      i_read_error
  ));
`endif

endmodule
