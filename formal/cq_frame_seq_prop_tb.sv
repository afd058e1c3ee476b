// Frame sequencer harness under random stimulus

module cq_frame_seq_prop_tb
  import cq_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int CYCLES = 40000,
    parameter int SEED = 1
);

  logic i_clk;
  logic i_rst_n = 1'b0;
  logic i_init_done;
  logic [NUM_PORTS-1:0] i_frame_sync;
  cq_port_cfg_t [NUM_PORTS-1:0] i_port_cfg;
  cq_quiet_t [NUM_PORTS-1:0] i_quiet;
  logic [NUM_PORTS-1:0] i_commit_armed;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] i_pending_scale;
  logic [1:0] i_req_pop;
  logic [1:0] i_done;
  logic [1:0][PORT_W-1:0] i_done_port;
  int pops;
  int deep_waits;
  int seed;

  // Run the clock
  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  cq_frame_seq_prop #(
      .NUM_PORTS(NUM_PORTS)
  ) u_prop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .i_frame_sync   (i_frame_sync),
      .i_port_cfg     (i_port_cfg),
      .i_quiet        (i_quiet),
      .i_commit_armed (i_commit_armed),
      .i_pending_scale(i_pending_scale),
      .i_req_pop      (i_req_pop),
      .i_done         (i_done),
      .i_done_port    (i_done_port)
  );

  // Count pops and full queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pops <= 0;
      deep_waits <= 0;
    end else begin
      pops <= pops + $countones(i_req_pop);
      deep_waits <= deep_waits + int'(u_prop.fill_r[0] == 2'(NUM_PORTS / 2));
    end
  end

  // Drive legal random stimulus after the clock edge
  task automatic drive();
    i_init_done = ($urandom % 64) != 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      i_frame_sync[p] = ($urandom % 6) == 0;
      if (($urandom % 200) == 0) i_port_cfg[p].enable = ~i_port_cfg[p].enable;
      i_port_cfg[p].cycle_log2 = 2'($urandom);
      i_commit_armed[p] = ($urandom % 8) == 0;
      i_pending_scale[p] = SCALE_W'($urandom);
    end
    for (int e = 0; e < 2; e++) begin
      i_req_pop[e] = u_prop.req_valid[e] && (($urandom % 5) == 0);
    end
    i_done = '0;
  endtask

  initial begin
    seed = SEED;
    void'($urandom(seed));
    i_init_done  = 1'b0;
    i_frame_sync = '0;
    i_port_cfg   = '0;
    for (int p = 0; p < NUM_PORTS; p++) i_port_cfg[p].enable = 1'b1;
    i_quiet = '0;
    i_commit_armed = '0;
    i_pending_scale = '0;
    i_req_pop = '0;
    i_done = '0;
    i_done_port = '0;
    repeat (4) @(posedge i_clk);
    #0.5 i_rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge i_clk);
      #0.5 drive();
      if (cycle % 10000 == 0) $display("cycle %0d", cycle);
    end
    @(posedge i_clk);
    $display("%0d requests popped, %0d clock cycles with a full queue", pops, deep_waits);
    if (pops == 0 || deep_waits == 0) $fatal(1, "queue never exercised");
    $finish;
  end

endmodule
