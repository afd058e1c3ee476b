// Frame sequencer proof harness

module cq_frame_seq_prop
  import cq_pkg::*;
#(
    parameter  int VARIANT   = VARIANT_XGS,
    parameter  int NUM_PORTS = 4,
    localparam int PPE       = NUM_PORTS / 2
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_init_done,
    input logic         [NUM_PORTS-1:0]              i_frame_sync,
    input cq_port_cfg_t [NUM_PORTS-1:0]              i_port_cfg,
    input cq_quiet_t    [NUM_PORTS-1:0]              i_quiet,
    input logic         [NUM_PORTS-1:0]              i_commit_armed,
    input logic         [NUM_PORTS-1:0][SCALE_W-1:0] i_pending_scale,
    input logic         [          1:0]              i_req_pop,
    input logic         [          1:0]              i_done,
    input logic         [          1:0][ PORT_W-1:0] i_done_port
);

  localparam int ORDER_W = $clog2(PPE);
  localparam int FILL_W = $clog2(PPE + 1);

  // Sequencer outputs
  logic [1:0] req_valid;
  cq_request_t [1:0] req;
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] frame_number;

  // Queue model, port slots of each engine in sync order
  logic [FILL_W-1:0] fill_r[2];
  logic [FILL_W-1:0] fill_nxt[2];
  logic [PPE-1:0][ORDER_W-1:0] order_r[2];
  logic [PPE-1:0][ORDER_W-1:0] order_nxt[2];
  logic [NUM_PORTS-1:0] arrive;
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] frame_r;
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] queued_frame_r;
  logic [1:0][PORT_W-1:0] head_port;
  logic [1:0][FRAME_NUM_W-1:0] head_frame;

  // Outputs outside the proof stay open
  /* verilator lint_off PINCONNECTEMPTY */
  cq_frame_seq #(
      .VARIANT  (VARIANT),
      .NUM_PORTS(NUM_PORTS)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_frame_sync     (i_frame_sync),
      .i_port_cfg       (i_port_cfg),
      .i_quiet          (i_quiet),
      .o_quiet_applied  (),
      .o_quiet_late     (),
      .i_commit_armed   (i_commit_armed),
      .o_commit_taken   (),
      .i_pending_scale  (i_pending_scale),
      .o_assured_scale  (),
      .i_pending_gap    ('0),
      .i_pending_shift  ('0),
      .i_pending_fec    ('0),
      .o_req_valid      (req_valid),
      .o_req            (req),
      .i_req_pop        (i_req_pop),
      .i_done           (i_done),
      .i_done_port      (i_done_port),
      .o_done_in_time   (),
      .o_obs_sync       (),
      .o_obs_opens_cycle(),
      .o_list_sync      (),
      .o_list_frame     (),
      .o_list_requested (),
      .o_list_enabled   (),
      .o_replaced       (),
      .o_latency_valid  (),
      .o_latency        (),
      .o_frame_number   (frame_number)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count frames and take the requests of enabled ports
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      arrive[p] = i_frame_sync[p] & i_init_done & i_port_cfg[p].enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
      queued_frame_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_frame_sync[p] && i_init_done) begin
          frame_r[p] <= frame_r[p] + 1'b1;
        end
        if (arrive[p]) begin
          queued_frame_r[p] <= frame_r[p] + 1'b1;
        end
      end
    end
  end

  // Pop the head, then append new ports in port order
  // A port that syncs while it waits keeps its place, unless its request is popped in the same
  // clock cycle, in which case the new request goes to the back.
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic present;
      order_nxt[e] = order_r[e];
      fill_nxt[e]  = fill_r[e];
      if (i_req_pop[e] && (fill_r[e] != '0)) begin
        for (int slot = 0; slot < PPE - 1; slot++) begin
          order_nxt[e][slot] = order_r[e][slot+1];
        end
        fill_nxt[e] = fill_r[e] - 1'b1;
      end
      for (int i = 0; i < PPE; i++) begin
        present = 1'b0;
        for (int slot = 0; slot < PPE; slot++) begin
          if ((FILL_W'(slot) < fill_nxt[e]) && (order_nxt[e][slot] == ORDER_W'(i))) begin
            present = 1'b1;
          end
        end
        if (arrive[e*PPE+i] && !present) begin
          order_nxt[e][fill_nxt[e][ORDER_W-1:0]] = ORDER_W'(i);
          fill_nxt[e] = fill_nxt[e] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 2; e++) begin
      if (!i_rst_n) begin
        fill_r[e]  <= '0;
        order_r[e] <= '0;
      end else begin
        fill_r[e]  <= fill_nxt[e];
        order_r[e] <= order_nxt[e];
      end
    end
  end

  // Name the expected head of each engine
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      head_port[e]  = PORT_W'(e * PPE) + PORT_W'(order_r[e][0]);
      head_frame[e] = queued_frame_r[head_port[e]];
    end
  end

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Constrain the environment
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    for (int e = 0; e < 2; e++) begin
      if (i_req_pop[e]) begin
        assume (req_valid[e]);
      end
    end
  end

`ifndef FORMAL_NO_LEMMAS
  logic [NUM_PORTS-1:0] waiting;

  // Mark the ports in the queue model
  always_comb begin
    waiting = '0;
    for (int e = 0; e < 2; e++) begin
      for (int slot = 0; slot < PPE; slot++) begin
        if (FILL_W'(slot) < fill_r[e]) begin
          waiting[e*PPE+order_r[e][slot]] = 1'b1;
        end
      end
    end
  end

  // Prove the lemmas that make the checks inductive
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      for (int e = 0; e < 2; e++) begin
        assert (fill_r[e] <= FILL_W'(PPE));
        for (int i = 0; i < PPE; i++) begin
          for (int j = 0; j < PPE; j++) begin
            if ((i < j) && (FILL_W'(j) < fill_r[e])) begin
              assert (order_r[e][i] != order_r[e][j]);
              assert (u_seq.older_r[e][order_r[e][i]][order_r[e][j]]);
              assert (!u_seq.older_r[e][order_r[e][j]][order_r[e][i]]);
            end
          end
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        assert (u_seq.pending_r[p] == waiting[p]);
        assert (!waiting[p] || (u_seq.req_r[p].frame == queued_frame_r[p]));
        assert (!waiting[p] || (u_seq.req_r[p].port == PORT_W'(p)));
      end
    end
  end
`endif

  // Check each engine head against the queue model
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (frame_number == frame_r);
      for (int e = 0; e < 2; e++) begin
        assert (req_valid[e] == (fill_r[e] != '0));
        assert (!req_valid[e] || (req[e].port == head_port[e]));
        assert (!req_valid[e] || (req[e].frame == head_frame[e]));
      end
    end
  end
`else
  // Frame counters follow the syncs
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_number == frame_r);

  for (genvar e = 0; e < 2; e++) begin : g_check
    // Environment rule, checked in simulation
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_pop[e] |-> req_valid[e]);

    // A request waits until popped, once
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid[e] == (fill_r[e] != '0));

    // Head is the oldest waiting port with its newest snapshot
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid[e] |-> (req[e].port == head_port[e]) && (req[e].frame == head_frame[e]));
  end
`endif

endmodule
