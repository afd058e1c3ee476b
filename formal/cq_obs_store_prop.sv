// Observation store proof harness

module cq_obs_store_prop
  import cq_pkg::*;
#(
    parameter int TCONTS_PER_PORT = 4,
    localparam int LIDX_W = $clog2(TCONTS_PER_PORT)
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_update_valid,
    input cq_obs_update_t              i_update,
    input logic                        i_sync,
    input logic                        i_opens_cycle,
    input logic                        i_eng_rd_en,
    input logic           [LIDX_W-1:0] i_eng_rd_index,
    input logic                        i_eng_clr_en,
    input logic           [LIDX_W-1:0] i_eng_clr_index,
    input logic                        i_eng_read_done,
    input logic                        i_track_bank,
    input logic           [LIDX_W-1:0] i_track_index
);

  localparam logic [OBS_W-1:0] OBS_MAX = '1;
  localparam logic [FRAME_CNT_W-1:0] COUNT_MAX = '1;
  localparam int SWAP_GUARD = 3;

  // Store outputs
  logic init_done;
  logic update_ready;
  cq_obs_t eng_rd_data;
  logic [FRAME_CNT_W-1:0] closed_count;
  logic closed_unread;

  // Bank model
  logic open_bank_r;
  logic unread_r;
  logic [FRAME_CNT_W-1:0] open_count_r;
  logic [FRAME_CNT_W-1:0] closed_count_r;
  logic [FRAME_CNT_W-1:0] count_plus;
  logic sync_taken;
  logic swap;
  logic [SWAP_GUARD-1:0] swap_history_r;

  // Tracked entry model
  logic accept;
  logic track_update;
  logic track_clear;
  logic track_read;
  cq_obs_t shadow_r;
  cq_obs_t shadow_nxt;
  logic [OBS_W:0] data_wide;
  logic [OBS_W:0] idle_wide;

  // Read by the formal checks and the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_LATENCY-1:0] check_valid_r;
  cq_obs_t check_expected_r[RAM_LATENCY];
  /* verilator lint_on UNUSEDSIGNAL */

  cq_obs_store #(
      .TCONTS_PER_PORT(TCONTS_PER_PORT)
  ) u_store (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (init_done),
      .i_update_valid (i_update_valid),
      .i_update       (i_update),
      .o_update_ready (update_ready),
      .i_sync         (i_sync),
      .i_opens_cycle  (i_opens_cycle),
      .i_eng_rd_en    (i_eng_rd_en),
      .i_eng_rd_index (i_eng_rd_index),
      .o_eng_rd_data  (eng_rd_data),
      .i_eng_clr_en   (i_eng_clr_en),
      .i_eng_clr_index(i_eng_clr_index),
      .o_closed_count (closed_count),
      .i_eng_read_done(i_eng_read_done),
      .o_closed_unread(closed_unread)
  );

  // Swap as the interface specification words it
  assign sync_taken = i_sync & init_done;
  assign swap = sync_taken & i_opens_cycle & (~unread_r | i_eng_read_done);
  assign count_plus = (open_count_r == COUNT_MAX) ? COUNT_MAX : open_count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_bank_r <= 1'b0;
      unread_r <= 1'b0;
      open_count_r <= '0;
      closed_count_r <= '0;
      swap_history_r <= '0;
    end else begin
      swap_history_r <= {swap_history_r[SWAP_GUARD-2:0], swap};
      if (swap) begin
        open_bank_r <= ~open_bank_r;
        unread_r <= 1'b1;
        open_count_r <= '0;
        closed_count_r <= count_plus;
      end else begin
        if (i_eng_read_done) begin
          unread_r <= 1'b0;
        end
        if (sync_taken) begin
          open_count_r <= count_plus;
        end
      end
    end
  end

  // Select the events of the tracked entry
  assign accept = i_update_valid & update_ready;
  assign track_update = accept & (open_bank_r == i_track_bank) &
      (i_update.index == LOCAL_W'(i_track_index));
  assign track_clear = i_eng_clr_en & (open_bank_r != i_track_bank) &
      (i_eng_clr_index == i_track_index);
  assign track_read = i_eng_rd_en & (open_bank_r != i_track_bank) &
      (i_eng_rd_index == i_track_index);

  // Sum the tracked entry with saturation
  always_comb begin
    data_wide  = {1'b0, shadow_r.data_units} + (OBS_W + 1)'(i_update.data_units);
    idle_wide  = {1'b0, shadow_r.idle_units} + (OBS_W + 1)'(i_update.idle_units);
    shadow_nxt = shadow_r;
    if (track_update) begin
      shadow_nxt.data_units = (data_wide > (OBS_W + 1)'(OBS_MAX)) ? OBS_MAX : OBS_W'(data_wide);
      shadow_nxt.idle_units = (idle_wide > (OBS_W + 1)'(OBS_MAX)) ? OBS_MAX : OBS_W'(idle_wide);
      shadow_nxt.invalid = shadow_r.invalid | i_update.invalid;
    end else if (track_clear) begin
      shadow_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // Delay the expected entry to the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else begin
      check_valid_r <= {check_valid_r[RAM_LATENCY-2:0], track_read};
    end
    check_expected_r[0] <= shadow_r;
    for (int stage = 1; stage < RAM_LATENCY; stage++) begin
      check_expected_r[stage] <= check_expected_r[stage-1];
    end
  end

`ifdef FORMAL
  logic started_r = 1'b0;
  logic track_bank_r;
  logic [LIDX_W-1:0] track_index_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    track_bank_r <= i_track_bank;
    track_index_r <= i_track_index;
  end

  // Constrain the environment
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_track_bank == track_bank_r);
      assume (i_track_index == track_index_r);
    end
    assume ({1'b0, i_update.index} < (LOCAL_W + 1)'(TCONTS_PER_PORT));
    if (!init_done || (swap_history_r != '0)) begin
      assume (!i_eng_rd_en && !i_eng_clr_en);
    end
    if (i_eng_rd_en && i_eng_clr_en) begin
      assume (i_eng_rd_index[0] != i_eng_clr_index[0]);
    end
  end

`ifndef FORMAL_NO_LEMMAS
  // Look into the store for the proof lemmas
  localparam int RAMS = 4;
  localparam int HALF_DEPTH = TCONTS_PER_PORT / 2;
  localparam int ROW_W = LIDX_W - 1;

  cq_obs_t ram_mem[RAMS][HALF_DEPTH];
  logic ram_read[RAMS];
  logic [ROW_W-1:0] ram_read_addr[RAMS];
  logic [1:0] track_ram;
  logic [ROW_W-1:0] track_row;
  cq_obs_t track_mem;
  logic pend_read;
  logic pend_add;
  logic pend_write;
  cq_obs_t read_sum;
  cq_obs_t write_read_sum;

  for (genvar r = 0; r < RAMS; r++) begin : g_ram_view
    assign ram_read[r] = u_store.g_ram[r].u_ram.read_r;
    assign ram_read_addr[r] = u_store.g_ram[r].u_ram.g_flop.read_addr_r;
    for (genvar row = 0; row < HALF_DEPTH; row++) begin : g_row
      assign ram_mem[r][row] = u_store.g_ram[r].u_ram.g_flop.mem[row];
    end
  end

  function automatic cq_obs_t add_entry(input cq_obs_t base, input logic [UNIT_W-1:0] data_units,
                                        input logic [UNIT_W-1:0] idle_units, input logic invalid);
    logic [OBS_W:0] data_sum;
    logic [OBS_W:0] idle_sum;
    data_sum = {1'b0, base.data_units} + (OBS_W + 1)'(data_units);
    idle_sum = {1'b0, base.idle_units} + (OBS_W + 1)'(idle_units);
    add_entry.invalid = base.invalid | invalid;
    add_entry.data_units = (data_sum > (OBS_W + 1)'(OBS_MAX)) ? OBS_MAX : OBS_W'(data_sum);
    add_entry.idle_units = (idle_sum > (OBS_W + 1)'(OBS_MAX)) ? OBS_MAX : OBS_W'(idle_sum);
  endfunction

  assign track_ram = {i_track_bank, i_track_index[0]};
  assign track_row = i_track_index[LIDX_W-1:1];
  assign track_mem = ram_mem[track_ram][track_row];
  assign pend_read = u_store.read_valid_r & (u_store.read_r.bank == i_track_bank) &
      (u_store.read_r.index == i_track_index);
  assign pend_add = u_store.add_valid_r & (u_store.add_r.bank == i_track_bank) &
      (u_store.add_r.index == i_track_index);
  assign pend_write = u_store.write_valid_r & (u_store.write_bank_r == i_track_bank) &
      (u_store.write_index_r == i_track_index);
  assign read_sum = add_entry(
      track_mem, u_store.read_r.data_units, u_store.read_r.idle_units, u_store.read_r.invalid
  );
  assign write_read_sum = add_entry(
      u_store.write_entry_r,
      u_store.read_r.data_units,
      u_store.read_r.idle_units,
      u_store.read_r.invalid
  );

  // Prove the lemmas that make the checks inductive
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (u_store.open_bank_r == open_bank_r);
      assert (u_store.open_count_r == open_count_r);
      assert (!(u_store.read_valid_r && u_store.add_valid_r));
      assert (!(u_store.add_valid_r && u_store.write_valid_r));
      assert (init_done || !(u_store.read_valid_r || u_store.add_valid_r || u_store.write_valid_r));
      assert (init_done || (shadow_r == '0));
      assert (init_done || (check_valid_r == '0));
      assert (init_done || (track_row >= u_store.init_row_r) || (track_mem == '0));
      assert (!u_store.read_valid_r || (u_store.read_r.bank == open_bank_r) || swap_history_r[0]);
      assert (!u_store.add_valid_r || (u_store.add_r.bank == open_bank_r) ||
          (swap_history_r[1:0] != '0));
      assert (!u_store.write_valid_r || (u_store.write_bank_r == open_bank_r) ||
          (swap_history_r != '0));
      assert (!pend_read || (ram_read[track_ram] && (ram_read_addr[track_ram] == track_row)));
      assert (!pend_add || (u_store.add_sum == shadow_r));
      assert (!pend_write || pend_read || (u_store.write_entry_r == shadow_r));
      assert (!pend_write || !pend_read || (write_read_sum == shadow_r));
      assert (!pend_read || pend_write || (read_sum == shadow_r));
      assert (!init_done || pend_read || pend_add || pend_write || (track_mem == shadow_r));
      assert (!check_valid_r[0] || (ram_read[track_ram] && (ram_read_addr[track_ram] == track_row) &&
          (track_mem == check_expected_r[0]) && (u_store.engine_bank_r[0] == i_track_bank) &&
          (u_store.engine_half_r[0] == i_track_index[0])));
    end
  end

`endif

  // Check the tracked entry and the bank state
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (!check_valid_r[RAM_LATENCY-1] ||
          (eng_rd_data.data_units == check_expected_r[RAM_LATENCY-1].data_units));
      assert (!check_valid_r[RAM_LATENCY-1] ||
          (eng_rd_data.idle_units == check_expected_r[RAM_LATENCY-1].idle_units));
      assert (!check_valid_r[RAM_LATENCY-1] ||
          (eng_rd_data.invalid == check_expected_r[RAM_LATENCY-1].invalid));
      assert (closed_unread == unread_r);
      assert (closed_count == closed_count_r);
    end
  end
`else
  // Environment rules, checked in simulation
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_track_bank));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_track_index));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, i_update.index} < (LOCAL_W + 1)'(TCONTS_PER_PORT));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done || (swap_history_r != '0) |-> !i_eng_rd_en && !i_eng_clr_en);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eng_rd_en && i_eng_clr_en |-> i_eng_rd_index[0] != i_eng_clr_index[0]);

  // Read data of the tracked entry is its sum since the last clear
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_read |-> ##RAM_LATENCY eng_rd_data.data_units == $past(
      shadow_r.data_units, RAM_LATENCY
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_read |-> ##RAM_LATENCY eng_rd_data.idle_units == $past(
      shadow_r.idle_units, RAM_LATENCY
  ));

  // Invalid stays set until the clear
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_read |-> ##RAM_LATENCY eng_rd_data.invalid == $past(
      shadow_r.invalid, RAM_LATENCY
  ));

  // Unread bit and frame count follow the swaps
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_unread == unread_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_count == closed_count_r);
`endif

endmodule
