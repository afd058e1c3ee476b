// Forecast unit harness under random stimulus

module cq_forecast_prop_tb
  import cq_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int FORECAST_CHANNELS = 2,
    parameter int TCONTS_PER_PORT = 4,
    parameter int CYCLES = 40000,
    parameter int SEED = 1
);

  localparam int ENGINES = 2;
  localparam int SYNC_GAP = 12;

  logic i_clk;
  logic i_rst_n = 1'b0;
  logic i_fc_valid;
  logic [PORT_W-1:0] i_fc_port;
  logic [FC_CHANNEL_W-1:0] i_fc_channel;
  logic [FC_SLOT_W-1:0] i_fc_slot;
  logic [FC_BYTES_W-1:0] i_fc_bytes;
  cq_fc_cfg_t [NUM_PORTS-1:0] i_cfg;
  logic [NUM_PORTS-1:0] i_sync;
  logic [1:0] i_rd_valid;
  logic [1:0][FC_CHANNEL_W-1:0] i_rd_channel;
  logic [1:0][LOCAL_W-1:0] i_rd_index;
  logic [1:0][FRAME_NUM_W-1:0] i_rd_frame;
  logic [1:0] i_pass_start;
  logic [1:0] i_pass_end;
  logic [1:0][FRAME_NUM_W-1:0] i_pass_frame;
  int hits;
  int taken;
  int clears;
  int lates;
  int seed;

  // Run the clock
  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  cq_forecast_prop #(
      .NUM_PORTS(NUM_PORTS),
      .FORECAST_CHANNELS(FORECAST_CHANNELS),
      .TCONTS_PER_PORT(TCONTS_PER_PORT),
      .SYNC_GAP(SYNC_GAP)
  ) u_prop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_fc_valid  (i_fc_valid),
      .i_fc_port   (i_fc_port),
      .i_fc_channel(i_fc_channel),
      .i_fc_slot   (i_fc_slot),
      .i_fc_bytes  (i_fc_bytes),
      .i_cfg       (i_cfg),
      .i_sync      (i_sync),
      .i_rd_valid  (i_rd_valid),
      .i_rd_channel(i_rd_channel),
      .i_rd_index  (i_rd_index),
      .i_rd_frame  (i_rd_frame),
      .i_pass_start(i_pass_start),
      .i_pass_end  (i_pass_end),
      .i_pass_frame(i_pass_frame)
  );

  // Count hits, records taken, clears of stored units and late shares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits   <= 0;
      taken  <= 0;
      clears <= 0;
      lates  <= 0;
    end else begin
      hits   <= hits + $countones(u_prop.rd_hit);
      taken  <= taken + int'(u_prop.record_taken);
      clears <= clears + int'(u_prop.cleared_delta != '0);
      lates  <= lates + int'(u_prop.events[0].late_share) + int'(u_prop.events[1].late_share);
    end
  end

  // Drive legal random stimulus after the clock edge
  task automatic drive();
    int port;
    int offset;
    i_fc_valid = ($urandom % 3) == 0;
    port = $urandom % NUM_PORTS;
    offset = int'($urandom % 48) - 8;
    i_fc_port = PORT_W'(port);
    i_fc_channel = FC_CHANNEL_W'(($urandom % 8) == 0 ? 2 + $urandom % 4 : $urandom % 2);
    i_fc_slot = FC_SLOT_W'((u_prop.frame_r[port] + FRAME_NUM_W'(offset) - i_cfg[port].epoch) >>
                           i_cfg[port].slot_log2);
    i_fc_bytes = FC_BYTES_W'($urandom % 64);
    for (int p = 0; p < NUM_PORTS; p++) begin
      i_sync[p] = (u_prop.gap_r[p] >= 4'(SYNC_GAP)) && (($urandom % 40) == 0);
      if (($urandom % 3000) == 0) i_cfg[p].enable = ~i_cfg[p].enable;
    end
    for (int e = 0; e < ENGINES; e++) begin
      i_pass_start[e] = 1'b0;
      i_pass_end[e]   = 1'b0;
      i_rd_valid[e]   = 1'b0;
      if (!u_prop.in_pass_r[e]) begin
        i_pass_start[e] = ($urandom % 30) == 0;
      end else begin
        i_pass_end[e] = ($urandom % 8) == 0;
      end
      i_pass_frame[e] = u_prop.frame_r[e];
      if (i_pass_start[e] || (u_prop.in_pass_r[e] && !i_pass_end[e])) begin
        i_rd_valid[e] = ($urandom % 2) == 0;
      end
      i_rd_channel[e] = FC_CHANNEL_W'($urandom % 2);
      i_rd_index[e]   = LOCAL_W'($urandom % TCONTS_PER_PORT);
      i_rd_frame[e]   = u_prop.frame_r[e] + FRAME_NUM_W'($urandom % 3);
    end
  endtask

  initial begin
    seed = SEED;
    void'($urandom(seed));
    i_fc_valid = 1'b0;
    i_fc_port = '0;
    i_fc_channel = '0;
    i_fc_slot = '0;
    i_fc_bytes = '0;
    i_sync = '0;
    i_rd_valid = '0;
    i_rd_channel = '0;
    i_rd_index = '0;
    i_rd_frame = '0;
    i_pass_start = '0;
    i_pass_end = '0;
    i_pass_frame = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      i_cfg[p].enable = 1'b1;
      i_cfg[p].slot_log2 = FC_SLOT_LOG2_W'($urandom);
      i_cfg[p].epoch = FRAME_NUM_W'($urandom);
      i_cfg[p].overhead = UNIT_W'($urandom % 4);
    end
    repeat (4) @(posedge i_clk);
    #0.5 i_rst_n = 1'b1;
    while (!u_prop.init_done) @(posedge i_clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge i_clk);
      #0.5 drive();
      if (cycle % 10000 == 0) $display("cycle %0d", cycle);
    end
    @(posedge i_clk);
    #0.5 i_fc_valid = 1'b0;
    i_sync = '0;
    i_rd_valid = '0;
    i_pass_start = '0;
    i_pass_end = u_prop.in_pass_r;
    @(posedge i_clk);
    #0.5 i_pass_end = '0;
    repeat (200) @(posedge i_clk);
    $display("%0d records taken, %0d hits, %0d clears of stored units, %0d late shares", taken,
             hits, clears, lates);
    if (taken == 0 || hits == 0 || clears == 0 || lates == 0) $fatal(1, "harness not exercised");
    $finish;
  end

endmodule
