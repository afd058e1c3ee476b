// Observation banks with read-modify-write

module cq_obs_store
  import cq_pkg::*;
#(
    parameter int TCONTS_PER_PORT = 1024
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    output logic                                         o_init_done,
    input  logic                                         i_update_valid,
    input  cq_obs_update_t                               i_update,
    output logic                                         o_update_ready,
    input  logic                                         i_sync,
    input  logic                                         i_opens_cycle,
    input  logic                                         i_eng_rd_en,
    input  logic           [$clog2(TCONTS_PER_PORT)-1:0] i_eng_rd_index,
    output cq_obs_t                                      o_eng_rd_data,
    input  logic                                         i_eng_clr_en,
    input  logic           [$clog2(TCONTS_PER_PORT)-1:0] i_eng_clr_index,
    output logic           [            FRAME_CNT_W-1:0] o_closed_count,
    input  logic                                         i_eng_read_done,
    output logic                                         o_closed_unread
);

  localparam int LIDX_W = $clog2(TCONTS_PER_PORT);
  localparam int HALF_DEPTH = TCONTS_PER_PORT / 2;
  localparam int ROW_W = LIDX_W - 1;
  localparam int BANKS = 2;
  localparam int HALVES = 2;
  localparam int RAMS = BANKS * HALVES;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(HALF_DEPTH - 1);
  localparam logic [OBS_W-1:0] OBS_MAX = '1;
  localparam logic [FRAME_CNT_W-1:0] COUNT_MAX = '1;

  // One update in the read-modify-write pipeline
  typedef struct packed {
    logic              bank;
    logic [LIDX_W-1:0] index;
    logic [UNIT_W-1:0] data_units;
    logic [UNIT_W-1:0] idle_units;
    logic              invalid;
  } pending_t;

  // Init sweep
  logic init_done_r;
  logic [ROW_W-1:0] init_row_r;

  // Banks and frame counts
  logic open_bank_r;
  logic closed_bank;
  logic [FRAME_CNT_W-1:0] open_count_r;
  logic [FRAME_CNT_W-1:0] closed_count_r;
  logic closed_unread_r;
  logic [FRAME_CNT_W-1:0] count_plus;
  logic sync_taken;
  logic swap;

  // Update pipeline
  logic accept;
  pending_t incoming;
  logic read_valid_r;
  pending_t read_r;
  logic add_valid_r;
  pending_t add_r;
  logic add_forward_r;
  logic write_valid_r;
  logic write_bank_r;
  logic [LIDX_W-1:0] write_index_r;
  cq_obs_t write_entry_r;
  cq_obs_t recent_entry_r;
  cq_obs_t add_base;
  cq_obs_t add_sum;
  logic [OBS_W:0] data_wide;
  logic [OBS_W:0] idle_wide;

  // Engine read select
  logic [RAM_LATENCY-1:0] engine_bank_r;
  logic [RAM_LATENCY-1:0] engine_half_r;

  // RAM ports
  logic ram_en[RAMS];
  logic ram_we[RAMS];
  logic [ROW_W-1:0] ram_addr[RAMS];
  cq_obs_t ram_wdata[RAMS];
  cq_obs_t ram_rdata[RAMS];
  logic update_read_hit[RAMS];
  logic update_write_hit[RAMS];
  logic engine_read_hit[RAMS];
  logic engine_clear_hit[RAMS];

  // Sweep all four RAMs once after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_row_r  <= '0;
    end else if (!init_done_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == LAST_ROW) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // Count frames and swap at a DBA-cycle boundary
  // A read finishing in the clock cycle of the sync counts as read, so the swap goes ahead.
  assign sync_taken = i_sync & init_done_r;
  assign count_plus = (open_count_r == COUNT_MAX) ? COUNT_MAX : open_count_r + 1'b1;
  assign swap = sync_taken & i_opens_cycle & (~closed_unread_r | i_eng_read_done);
  assign closed_bank = ~open_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_bank_r <= 1'b0;
      open_count_r <= '0;
      closed_count_r <= '0;
      closed_unread_r <= 1'b0;
    end else begin
      if (swap) begin
        open_bank_r <= ~open_bank_r;
        open_count_r <= '0;
        closed_count_r <= count_plus;
      end else if (sync_taken) begin
        open_count_r <= count_plus;
      end
      if (swap) begin
        closed_unread_r <= 1'b1;
      end else if (i_eng_read_done) begin
        closed_unread_r <= 1'b0;
      end
    end
  end

  assign o_closed_count = closed_count_r;
  assign o_closed_unread = closed_unread_r;

  // Take an update when its RAM slots are free
  // Reads go in the clock cycle of acceptance and write-backs three clock cycles later. Refusing
  // the clock cycle after an acceptance and the clock cycle of a write-back keeps the two apart,
  // and ready is never low for two clock cycles in a row.
  assign o_update_ready = init_done_r & ~read_valid_r & ~write_valid_r;
  assign accept = i_update_valid & o_update_ready;

  assign incoming = '{
          bank: open_bank_r,
          index: i_update.index[LIDX_W-1:0],
          data_units: i_update.data_units,
          idle_units: i_update.idle_units,
          invalid: i_update.invalid
      };

  // Wait for the RAM data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r  <= 1'b0;
      add_valid_r   <= 1'b0;
      add_forward_r <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      read_valid_r <= accept;
      add_valid_r <= read_valid_r;
      add_forward_r <= read_valid_r & write_valid_r & (read_r.bank == write_bank_r) &
          (read_r.index == write_index_r);
      write_valid_r <= add_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_r <= incoming;
    add_r  <= read_r;
  end

  // Add into the stored or the just written entry
  // The update two acceptances back writes one clock cycle after this update's read, so its sum
  // is taken from the register instead of the RAM.
  always_comb begin
    add_base = ram_rdata[{add_r.bank, add_r.index[0]}];
    if (add_forward_r) begin
      add_base = recent_entry_r;
    end
    data_wide = {1'b0, add_base.data_units} + (OBS_W + 1)'(add_r.data_units);
    idle_wide = {1'b0, add_base.idle_units} + (OBS_W + 1)'(add_r.idle_units);
    add_sum.invalid = add_base.invalid | add_r.invalid;
    add_sum.data_units = data_wide[OBS_W] ? OBS_MAX : data_wide[OBS_W-1:0];
    add_sum.idle_units = idle_wide[OBS_W] ? OBS_MAX : idle_wide[OBS_W-1:0];
  end

  // Hold the sum for the write-back and forwarding
  always_ff @(posedge i_clk) begin
    if (add_valid_r) begin
      write_bank_r  <= add_r.bank;
      write_index_r <= add_r.index;
      write_entry_r <= add_sum;
    end
    if (write_valid_r) begin
      recent_entry_r <= write_entry_r;
    end
  end

  // Track the engine read for the data select
  always_ff @(posedge i_clk) begin
    engine_bank_r <= {engine_bank_r[RAM_LATENCY-2:0], closed_bank};
    engine_half_r <= {engine_half_r[RAM_LATENCY-2:0], i_eng_rd_index[0]};
  end

  assign o_eng_rd_data = ram_rdata[{engine_bank_r[RAM_LATENCY-1], engine_half_r[RAM_LATENCY-1]}];

  // Drive the four RAMs, bank in the upper select bit
  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    localparam logic BANK = 1'(r / HALVES);
    localparam logic HALF = 1'(r % HALVES);

    assign update_read_hit[r] = accept & (open_bank_r == BANK) & (i_update.index[0] == HALF);
    assign update_write_hit[r] = write_valid_r & (write_bank_r == BANK) &
        (write_index_r[0] == HALF);
    assign engine_read_hit[r] = i_eng_rd_en & (closed_bank == BANK) & (i_eng_rd_index[0] == HALF);
    assign engine_clear_hit[r] = i_eng_clr_en & (closed_bank == BANK) &
        (i_eng_clr_index[0] == HALF);

    // Updates taken before a swap write the new closed bank for up to three clock cycles after
    // it, so the engine must not access that bank then. Should it clash anyway, the write-back
    // wins so no update is lost.
    always_comb begin
      ram_en[r] = ~init_done_r | update_read_hit[r] | update_write_hit[r] | engine_read_hit[r] |
          engine_clear_hit[r];
      ram_we[r] = ~init_done_r | update_write_hit[r] | engine_clear_hit[r];
      ram_wdata[r] = update_write_hit[r] ? write_entry_r : '0;
      if (!init_done_r) begin
        ram_addr[r] = init_row_r;
      end else if (update_write_hit[r]) begin
        ram_addr[r] = write_index_r[LIDX_W-1:1];
      end else if (engine_clear_hit[r]) begin
        ram_addr[r] = i_eng_clr_index[LIDX_W-1:1];
      end else if (update_read_hit[r]) begin
        ram_addr[r] = i_update.index[LIDX_W-1:1];
      end else begin
        ram_addr[r] = i_eng_rd_index[LIDX_W-1:1];
      end
    end

    cq_ram_1rw #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(OBS_ENTRY_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (ram_en[r]),
        .i_we   (ram_we[r]),
        .i_addr (ram_addr[r]),
        .i_wdata(ram_wdata[r]),
        .o_rdata(ram_rdata[r])
    );
  end

`ifndef SYNTHESIS
  // Valid held until ready
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_update_valid && !o_update_ready |=> i_update_valid && $stable(
      i_update
  ));

  // Update index within the port
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_update_valid |-> {1'b0, i_update.index} < (LOCAL_W + 1)'(TCONTS_PER_PORT));

  // Read and clear on different halves
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eng_rd_en && i_eng_clr_en |-> i_eng_rd_index[0] != i_eng_clr_index[0]);

  // At most one access per RAM and clock cycle
  for (genvar r = 0; r < RAMS; r++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {update_read_hit[r], update_write_hit[r], engine_read_hit[r], engine_clear_hit[r]}
    ));
  end

  // Engine idle during the init sweep
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !(i_eng_rd_en || i_eng_clr_en));

  // Ready never low twice in a row
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done_r && !o_update_ready |=> o_update_ready);
`endif

endmodule
