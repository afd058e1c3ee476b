// Observation store harness under random stimulus

module cq_obs_store_prop_tb
  import cq_pkg::*;
#(
    parameter int TCONTS_PER_PORT = 4,
    parameter int CYCLES = 40000,
    parameter int SEED = 1
);

  localparam int LIDX_W = $clog2(TCONTS_PER_PORT);
  localparam int TRACKS = 2 * TCONTS_PER_PORT;

  logic i_clk;
  logic i_rst_n = 1'b0;
  logic i_update_valid;
  cq_obs_update_t i_update;
  logic i_sync;
  logic i_opens_cycle;
  logic i_eng_rd_en;
  logic [LIDX_W-1:0] i_eng_rd_index;
  logic i_eng_clr_en;
  logic [LIDX_W-1:0] i_eng_clr_index;
  logic i_eng_read_done;
  int checked[TRACKS];
  int saturated[TRACKS];
  int invalid_seen[TRACKS];
  int seed;
  logic update_held_r;

  // Run the clock
  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // One harness per entry, all on the same stimulus
  for (genvar t = 0; t < TRACKS; t++) begin : g_track
    cq_obs_store_prop #(
        .TCONTS_PER_PORT(TCONTS_PER_PORT)
    ) u_prop (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_update_valid (i_update_valid),
        .i_update       (i_update),
        .i_sync         (i_sync),
        .i_opens_cycle  (i_opens_cycle),
        .i_eng_rd_en    (i_eng_rd_en),
        .i_eng_rd_index (i_eng_rd_index),
        .i_eng_clr_en   (i_eng_clr_en),
        .i_eng_clr_index(i_eng_clr_index),
        .i_eng_read_done(i_eng_read_done),
        .i_track_bank   (1'(t / TCONTS_PER_PORT)),
        .i_track_index  (LIDX_W'(t % TCONTS_PER_PORT))
    );

    // Count the checked reads
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        checked[t] <= 0;
        saturated[t] <= 0;
        invalid_seen[t] <= 0;
      end else if (u_prop.check_valid_r[RAM_LATENCY-1]) begin
        checked[t] <= checked[t] + 1;
        saturated[t] <= saturated[t] + int'(u_prop.eng_rd_data.data_units == '1);
        invalid_seen[t] <= invalid_seen[t] + int'(u_prop.eng_rd_data.invalid);
      end
    end
  end

  // Hold an update that was not taken
  always_ff @(posedge i_clk) begin
    update_held_r <= i_rst_n && i_update_valid && !g_track[0].u_prop.update_ready;
  end

  // Drive legal random stimulus after the clock edge
  task automatic drive();
    logic engine_allowed;
    engine_allowed = g_track[0].u_prop.init_done && (g_track[0].u_prop.swap_history_r == '0);
    if (!update_held_r) begin
      i_update_valid = ($urandom % 4) != 0;
      i_update = '0;
      i_update.index = LOCAL_W'($urandom % TCONTS_PER_PORT);
      i_update.data_units = (($urandom % 4) == 0) ? UNIT_W'($urandom) : '1 - UNIT_W'($urandom % 16);
      i_update.idle_units = UNIT_W'($urandom % 512);
      i_update.invalid = ($urandom % 64) == 0;
    end
    i_sync = ($urandom % 24) == 0;
    i_opens_cycle = ($urandom % 2) == 0;
    i_eng_read_done = ($urandom % 40) == 0;
    i_eng_rd_en = engine_allowed && (($urandom % 3) == 0);
    i_eng_rd_index = LIDX_W'($urandom % TCONTS_PER_PORT);
    i_eng_clr_en = engine_allowed && (($urandom % 150) == 0);
    i_eng_clr_index = LIDX_W'($urandom % TCONTS_PER_PORT);
    if (i_eng_rd_en && i_eng_clr_en && (i_eng_rd_index[0] == i_eng_clr_index[0])) begin
      i_eng_clr_index[0] = ~i_eng_clr_index[0];
    end
  endtask

  initial begin
    int total;
    int total_saturated;
    int total_invalid;
    seed = SEED;
    void'($urandom(seed));
    i_update_valid = 1'b0;
    i_update = '0;
    i_sync = 1'b0;
    i_opens_cycle = 1'b0;
    i_eng_rd_en = 1'b0;
    i_eng_rd_index = '0;
    i_eng_clr_en = 1'b0;
    i_eng_clr_index = '0;
    i_eng_read_done = 1'b0;
    repeat (4) @(posedge i_clk);
    #0.5 i_rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge i_clk);
      #0.5 drive();
      if (cycle % 10000 == 0) $display("cycle %0d", cycle);
    end
    @(posedge i_clk);
    total = 0;
    total_saturated = 0;
    total_invalid = 0;
    for (int t = 0; t < TRACKS; t++) begin
      $display("entry %0d: %0d reads checked", t, checked[t]);
      total += checked[t];
      total_saturated += saturated[t];
      total_invalid += invalid_seen[t];
      if (checked[t] == 0) $fatal(1, "entry %0d was never read", t);
    end
    $display("%0d reads checked, %0d saturated, %0d invalid", total, total_saturated,
             total_invalid);
    if (total_saturated == 0 || total_invalid == 0) begin
      $fatal(1, "saturation or invalid never reached");
    end
    $finish;
  end

endmodule
