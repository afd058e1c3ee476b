// Reset from unknown state

`timescale 1ns / 1ps

module cq_reset_x_tb
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 2,
    parameter int TCONTS_PER_PORT = 128,
    parameter int ONUS_PER_PORT = 32,
    parameter int FORECAST_CHANNELS = 8,
    parameter int RESET_CYCLES = 16,
    parameter int SYNCS = 3,
    parameter int SYNC_PERIOD = 3000
);

  localparam int ID_W = alloc_id_width(VARIANT);
  localparam int TABLE_SWEEP = TCONTS_PER_PORT * NUM_PORTS / 4;
  localparam int CALENDAR_SWEEP = 32 * FORECAST_CHANNELS;
  localparam int INIT_CYCLES = (TABLE_SWEEP > CALENDAR_SWEEP ? TABLE_SWEEP : CALENDAR_SWEEP) + 64;
  localparam int WATCHDOG_CYCLES = RESET_CYCLES + INIT_CYCLES + (SYNCS + 1) * SYNC_PERIOD + 1000;
  localparam realtime PERIOD = 2.353ns;

  // Register addresses and fields
  localparam logic [11:0] ID_ADDRESS = 12'h000;
  localparam logic [11:0] CONFIG0_ADDRESS = 12'h004;
  localparam logic [11:0] CONFIG1_ADDRESS = 12'h008;
  localparam logic [11:0] STATUS_ADDRESS = 12'h00C;
  localparam logic [15:0] ID_PREFIX = 16'h4351;
  localparam logic [31:0] PORT_ENABLE = 32'h0000_0001;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic [11:0] i_axi_awaddr = '0;
  logic i_axi_awvalid = 1'b0;
  logic o_axi_awready;
  logic [31:0] i_axi_wdata = '0;
  logic [3:0] i_axi_wstrb = '0;
  logic i_axi_wvalid = 1'b0;
  logic o_axi_wready;
  logic [1:0] o_axi_bresp;
  logic o_axi_bvalid;
  logic i_axi_bready = 1'b1;
  logic [11:0] i_axi_araddr = '0;
  logic i_axi_arvalid = 1'b0;
  logic o_axi_arready;
  logic [31:0] o_axi_rdata;
  logic [1:0] o_axi_rresp;
  logic o_axi_rvalid;
  logic i_axi_rready = 1'b1;
  logic o_irq;
  logic [NUM_PORTS-1:0] i_frame_sync = '0;
  logic [NUM_PORTS-1:0] i_desc_valid = '0;
  logic [NUM_PORTS-1:0][ID_W-1:0] i_desc_alloc_id = '0;
  logic [NUM_PORTS-1:0][UNIT_W-1:0] i_desc_length = '0;
  logic [NUM_PORTS-1:0] i_desc_idle = '0;
  logic [NUM_PORTS-1:0] i_desc_header_error = '0;
  logic [NUM_PORTS-1:0] i_desc_burst_start = '0;
  logic [NUM_PORTS-1:0][PROFILE_W-1:0] i_desc_profile = '0;
  logic [NUM_PORTS-1:0] i_desc_burst_end = '0;
  logic [NUM_PORTS-1:0] i_desc_lost = '0;
  logic [NUM_PORTS-1:0] i_dbru_valid = '0;
  logic [NUM_PORTS-1:0][ID_W-1:0] i_dbru_alloc_id = '0;
  logic [NUM_PORTS-1:0][OCCUPANCY_W-1:0] i_dbru_occupancy = '0;
  logic [NUM_PORTS-1:0] i_dbru_crc_error = '0;
  logic i_fc_valid = 1'b0;
  logic o_fc_ready;
  logic [PORT_W-1:0] i_fc_port = '0;
  logic [FC_CHANNEL_W-1:0] i_fc_channel = '0;
  logic [FC_SLOT_W-1:0] i_fc_slot = '0;
  logic [FC_BYTES_W-1:0] i_fc_bytes = '0;
  logic [NUM_PORTS-1:0] o_list_valid;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] o_list_data;
  logic [NUM_PORTS-1:0] o_list_last;
  logic [NUM_PORTS-1:0] i_list_ready = '1;

  int cycle = 0;
  int unknowns = 0;
  int failures = 0;
  bit in_reset = 1'b1;
  bit checking = 1'b0;
  int lists[NUM_PORTS];

  // Run the clock
  always #(PERIOD / 2) i_clk = ~i_clk;

  // Take the netlist, which has the build's port widths and no parameters
  cq_dba_top u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_axi_awaddr       (i_axi_awaddr),
      .i_axi_awvalid      (i_axi_awvalid),
      .o_axi_awready      (o_axi_awready),
      .i_axi_wdata        (i_axi_wdata),
      .i_axi_wstrb        (i_axi_wstrb),
      .i_axi_wvalid       (i_axi_wvalid),
      .o_axi_wready       (o_axi_wready),
      .o_axi_bresp        (o_axi_bresp),
      .o_axi_bvalid       (o_axi_bvalid),
      .i_axi_bready       (i_axi_bready),
      .i_axi_araddr       (i_axi_araddr),
      .i_axi_arvalid      (i_axi_arvalid),
      .o_axi_arready      (o_axi_arready),
      .o_axi_rdata        (o_axi_rdata),
      .o_axi_rresp        (o_axi_rresp),
      .o_axi_rvalid       (o_axi_rvalid),
      .i_axi_rready       (i_axi_rready),
      .o_irq              (o_irq),
      .i_frame_sync       (i_frame_sync),
      .i_desc_valid       (i_desc_valid),
      .i_desc_alloc_id    (i_desc_alloc_id),
      .i_desc_length      (i_desc_length),
      .i_desc_idle        (i_desc_idle),
      .i_desc_header_error(i_desc_header_error),
      .i_desc_burst_start (i_desc_burst_start),
      .i_desc_profile     (i_desc_profile),
      .i_desc_burst_end   (i_desc_burst_end),
      .i_desc_lost        (i_desc_lost),
      .i_dbru_valid       (i_dbru_valid),
      .i_dbru_alloc_id    (i_dbru_alloc_id),
      .i_dbru_occupancy   (i_dbru_occupancy),
      .i_dbru_crc_error   (i_dbru_crc_error),
      .i_fc_valid         (i_fc_valid),
      .o_fc_ready         (o_fc_ready),
      .i_fc_port          (i_fc_port),
      .i_fc_channel       (i_fc_channel),
      .i_fc_slot          (i_fc_slot),
      .i_fc_bytes         (i_fc_bytes),
      .o_list_valid       (o_list_valid),
      .o_list_data        (o_list_data),
      .o_list_last        (o_list_last),
      .i_list_ready       (i_list_ready)
  );

  // Report one unknown control output
  task automatic unknown(input string name, input logic [NUM_PORTS-1:0] value);
    unknowns++;
    if (unknowns <= 20) begin
      $error("cycle %0d: %s is %b%s", cycle, name, value, in_reset ? " during reset" : "");
    end
  endtask

  // Report one failed expectation
  task automatic fail(input string message);
    failures++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Check the control outputs in mid-cycle, once the inputs have settled
  always @(negedge i_clk) begin
    if (checking) begin
      if ($isunknown(o_axi_awready)) unknown("o_axi_awready", o_axi_awready);
      if ($isunknown(o_axi_wready)) unknown("o_axi_wready", o_axi_wready);
      if ($isunknown(o_axi_bvalid)) unknown("o_axi_bvalid", o_axi_bvalid);
      if ($isunknown(o_axi_bresp)) unknown("o_axi_bresp", o_axi_bresp);
      if ($isunknown(o_axi_arready)) unknown("o_axi_arready", o_axi_arready);
      if ($isunknown(o_axi_rvalid)) unknown("o_axi_rvalid", o_axi_rvalid);
      if ($isunknown(o_axi_rresp)) unknown("o_axi_rresp", o_axi_rresp);
      if ($isunknown(o_irq)) unknown("o_irq", o_irq);
      if ($isunknown(o_fc_ready)) unknown("o_fc_ready", o_fc_ready);
      if ($isunknown(o_list_valid)) unknown("o_list_valid", o_list_valid);
      if ($isunknown(o_list_last & o_list_valid)) unknown("o_list_last", o_list_last);
      if (in_reset && (o_list_valid !== '0 || o_axi_awready !== 1'b0 || o_axi_wready !== 1'b0
          || o_axi_arready !== 1'b0 || o_fc_ready !== 1'b0)) begin
        fail("a stream is valid, or an AXI channel or the forecast stream is ready, during reset");
      end
    end
  end

  // Count the lists streamed on each port
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (checking && !in_reset) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (o_list_valid[port] === 1'b1 && o_list_last[port] === 1'b1 && i_list_ready[port]) begin
          lists[port] <= lists[port] + 1;
        end
      end
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "cycle %0d: watchdog, the sequence did not finish", cycle);
    end
  end

  // Move to the next drive point, a quarter period after the edge
  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge i_clk);
    #(PERIOD / 4);
  endtask

  // Read one register, waiting for each handshake
  task automatic axi_read(input logic [11:0] address, output logic [31:0] data);
    i_axi_araddr  = address;
    i_axi_arvalid = 1'b1;
    do @(negedge i_clk); while (o_axi_arready !== 1'b1);
    step();
    i_axi_arvalid = 1'b0;
    while (o_axi_rvalid !== 1'b1) @(negedge i_clk);
    data = o_axi_rdata;
    if (o_axi_rresp !== 2'b00) fail($sformatf("read of 0x%03h answered %b", address, o_axi_rresp));
    step();
  endtask

  // Write one register, address and data together
  task automatic axi_write(input logic [11:0] address, input logic [31:0] data);
    bit address_taken = 1'b0;
    bit data_taken = 1'b0;
    i_axi_awaddr  = address;
    i_axi_awvalid = 1'b1;
    i_axi_wdata   = data;
    i_axi_wstrb   = 4'hF;
    i_axi_wvalid  = 1'b1;
    while (!(address_taken && data_taken)) begin
      @(negedge i_clk);
      address_taken = address_taken || (i_axi_awvalid && o_axi_awready === 1'b1);
      data_taken = data_taken || (i_axi_wvalid && o_axi_wready === 1'b1);
      step();
      if (address_taken) i_axi_awvalid = 1'b0;
      if (data_taken) i_axi_wvalid = 1'b0;
    end
    while (o_axi_bvalid !== 1'b1) @(negedge i_clk);
    if (o_axi_bresp !== 2'b00) fail($sformatf("write of 0x%03h answered %b", address, o_axi_bresp));
    step();
  endtask

  initial begin
    logic [31:0] data;
    int released;

    // Check that the design starts from unknown values, before the first edge
    $display("reset check: %0d ports of %0d T-CONTs, reset held for %0d cycles", NUM_PORTS,
             TCONTS_PER_PORT, RESET_CYCLES);
    #(PERIOD / 4);
    if (!$isunknown({o_axi_bvalid, o_axi_rvalid, o_list_valid})) begin
      fail("the stream and response valids are known before the first clock edge");
    end

    // Hold reset; every register has taken its reset value after the first edge
    step();
    checking = 1'b1;
    step(RESET_CYCLES - 1);
    i_rst_n  = 1'b1;
    in_reset = 1'b0;
    released = cycle;

    // Read from the first cycle after reset until the init sweep ends
    axi_read(ID_ADDRESS, data);
    if ($isunknown(data) || data[31:16] !== ID_PREFIX) fail($sformatf("ID read 0x%08h", data));

    // Check that the netlist is the build of the parameters
    axi_read(CONFIG0_ADDRESS, data);
    if (data[0] !== 1'(VARIANT) || data[12:8] !== 5'(NUM_PORTS)) begin
      fail($sformatf("CONFIG0 read 0x%08h", data));
    end
    axi_read(CONFIG1_ADDRESS, data);
    if (data[10:0] !== 11'(TCONTS_PER_PORT) || data[24:16] !== 9'(ONUS_PER_PORT)) begin
      fail($sformatf("CONFIG1 read 0x%08h", data));
    end
    do axi_read(STATUS_ADDRESS, data); while (data[0] !== 1'b1 && cycle - released <= INIT_CYCLES);
    if (data[0] !== 1'b1)
      fail($sformatf("init_done still low %0d cycles after reset", cycle - released));
    $display("reset check: init_done read %0d cycles after reset", cycle - released);
    if (o_fc_ready !== 1'b1) fail("o_fc_ready low after the init sweep");

    // Enable every port and stream a list at each sync
    for (int port = 0; port < NUM_PORTS; port++) begin
      axi_write(12'h100 + 12'(port * 'h40), PORT_ENABLE);
    end
    for (int sync = 0; sync < SYNCS; sync++) begin
      i_frame_sync = '1;
      step();
      i_frame_sync = '0;
      step(SYNC_PERIOD - 1);
      $display("reset check: cycle %0d, sync %0d done, lists %p, unknowns %0d", cycle, sync, lists,
               unknowns);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (lists[port] != SYNCS)
        fail($sformatf("port %0d streamed %0d lists for %0d syncs", port, lists[port], SYNCS));
    end

    // Finish
    checking = 1'b0;
    if (unknowns != 0 || failures != 0) begin
      $fatal(1, "reset check: FAIL, %0d unknown control outputs, %0d other failures in %0d cycles",
             unknowns, failures, cycle);
    end
    $display("reset check: PASS, every control output known in %0d cycles after reset",
             cycle - released);
    $finish;
  end

endmodule
