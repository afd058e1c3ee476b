// DBRu report intake and report store

module cq_dbru_intake
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ID_W = 14
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    output logic o_init_done,

    // Reports
    input logic                   i_dbru_valid,
    input logic [       ID_W-1:0] i_dbru_alloc_id,
    input logic [OCCUPANCY_W-1:0] i_dbru_occupancy,
    input logic                   i_dbru_crc_error,

    // Descriptor lookups of burst accounting
    input  logic               i_acct_lookup_valid,
    input  logic [   ID_W-1:0] i_acct_lookup_alloc_id,
    output logic               o_acct_lookup_ready,
    output logic               o_acct_lookup_valid,
    output logic               o_acct_lookup_found,
    output logic [LOCAL_W-1:0] o_acct_lookup_index,

    // Alloc-ID map lookup port
    output logic               o_map_lookup_valid,
    output logic [   ID_W-1:0] o_map_lookup_alloc_id,
    input  logic               i_map_lookup_valid,
    input  logic               i_map_lookup_found,
    input  logic [LOCAL_W-1:0] i_map_lookup_index,

    // Engine read
    input  logic                                     i_eng_rd_en,
    input  logic       [$clog2(TCONTS_PER_PORT)-1:0] i_eng_rd_index,
    output cq_report_t                               o_eng_rd_data,

    // Event pulses
    output logic o_crc_error,
    output logic o_unmapped
);

  localparam int LIDX_W = $clog2(TCONTS_PER_PORT);
  localparam int HALF_DEPTH = TCONTS_PER_PORT / 2;
  localparam int ROW_W = LIDX_W - 1;
  localparam int HALVES = 2;
  localparam int SEQ_WORD_W = HALVES * SEQ_W;
  localparam logic [OCCUPANCY_W-1:0] OCCUPANCY_MAX = '1;
  localparam int GPON_BLOCK_BYTES = 48;
  localparam int SCALED_W = OCCUPANCY_W + $clog2(GPON_BLOCK_BYTES);

  // Init sweep
  logic init_busy;
  logic init_done;
  logic [ROW_W-1:0] init_row;

  // Report register and lookup
  logic report_taken;
  logic report_valid_r;
  logic [ID_W-1:0] report_id_r;
  logic [OCCUPANCY_W-1:0] report_occupancy_r;
  logic [OCCUPANCY_W-1:0] report_units;
  logic [OCCUPANCY_W-1:0] flight_units_r;
  logic [MAP_LOOKUP_LATENCY-1:0] owner_report_r;
  logic answer_report;
  logic report_found;

  // Sequence read-modify-write
  logic [RAM_LATENCY-1:0] rmw_valid_r;
  logic [LIDX_W-1:0] rmw_index_r;
  logic [OCCUPANCY_W-1:0] rmw_units_r;
  logic seq_write;
  logic seq_en;
  logic [ROW_W-1:0] seq_addr;
  logic [HALVES-1:0][SEQ_W-1:0] seq_rdata;
  logic [HALVES-1:0][SEQ_W-1:0] seq_wdata;
  logic [SEQ_W-1:0] seq_next;

  // Store write register
  logic store_pending_r;
  logic [LIDX_W-1:0] store_index_r;
  cq_report_t store_entry_r;
  logic store_blocked;
  logic store_write;

  // Store halves
  logic engine_read_hit[HALVES];
  logic intake_write_hit[HALVES];
  logic store_en[HALVES];
  logic store_we[HALVES];
  logic [ROW_W-1:0] store_addr[HALVES];
  cq_report_t store_wdata[HALVES];
  cq_report_t store_rdata[HALVES];
  logic [RAM_LATENCY-1:0] engine_half_r;

  // Event pulses
  logic crc_error_r;
  logic unmapped_r;

  // Sweep the store and the sequences once after reset
  cq_init_sweep #(
      .DEPTH(HALF_DEPTH)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_busy (init_busy),
      .o_addr (init_row)
  );

  assign init_done = ~init_busy;
  assign o_init_done = init_done;

  // Take reports after the init sweep, drop those with a CRC error
  assign report_taken = i_dbru_valid & i_init_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
      crc_error_r <= 1'b0;
    end else begin
      report_valid_r <= report_taken & ~i_dbru_crc_error;
      crc_error_r <= report_taken & i_dbru_crc_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_taken) begin
      report_id_r <= i_dbru_alloc_id;
      report_occupancy_r <= i_dbru_occupancy;
    end
  end

  // Convert the occupancy to grant units
  if (VARIANT == VARIANT_GPON) begin : g_blocks
    logic [SCALED_W-1:0] scaled;

    assign scaled = SCALED_W'(report_occupancy_r) * SCALED_W'(GPON_BLOCK_BYTES);
    assign report_units = (scaled > SCALED_W'(OCCUPANCY_MAX)) ? OCCUPANCY_MAX :
        scaled[OCCUPANCY_W-1:0];
  end else begin : g_words
    assign report_units = report_occupancy_r;
  end

  // Share the lookup port
  // A report takes the port in the clock cycle after it arrives. Reports come at most one in three
  // clock cycles, so a descriptor lookup waits one clock cycle at most.
  assign o_acct_lookup_ready = ~report_valid_r;
  assign o_map_lookup_valid = report_valid_r | i_acct_lookup_valid;
  assign o_map_lookup_alloc_id = report_valid_r ? report_id_r : i_acct_lookup_alloc_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_report_r <= '0;
    end else begin
      owner_report_r <= {owner_report_r[MAP_LOOKUP_LATENCY-2:0], report_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_valid_r) begin
      flight_units_r <= report_units;
    end
  end

  // Route the answers
  assign answer_report = owner_report_r[MAP_LOOKUP_LATENCY-1];
  assign o_acct_lookup_valid = i_map_lookup_valid & ~answer_report;
  assign o_acct_lookup_found = i_map_lookup_found;
  assign o_acct_lookup_index = i_map_lookup_index;
  assign report_found = i_map_lookup_valid & answer_report & i_map_lookup_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unmapped_r <= 1'b0;
    end else begin
      unmapped_r <= i_map_lookup_valid & answer_report & ~i_map_lookup_found;
    end
  end

  // Read the entry's sequence and write it back one higher
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_valid_r <= '0;
    end else begin
      rmw_valid_r <= {rmw_valid_r[RAM_LATENCY-2:0], report_found};
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_found) begin
      rmw_index_r <= LIDX_W'(i_map_lookup_index);
      rmw_units_r <= flight_units_r;
    end
  end

  assign seq_write = rmw_valid_r[RAM_LATENCY-1];
  assign seq_next  = seq_rdata[rmw_index_r[0]] + 1'b1;

  always_comb begin
    seq_wdata = seq_rdata;
    seq_wdata[rmw_index_r[0]] = seq_next;
    if (!init_done) begin
      seq_wdata = '0;
    end
  end

  assign seq_en = ~init_done | report_found | seq_write;

  always_comb begin
    if (!init_done) begin
      seq_addr = init_row;
    end else if (seq_write) begin
      seq_addr = rmw_index_r[LIDX_W-1:1];
    end else begin
      seq_addr = i_map_lookup_index[LIDX_W-1:1];
    end
  end

  // One word holds the sequences of an even and an odd entry
  cq_ram_1rw #(
      .DEPTH(HALF_DEPTH),
      .WIDTH(SEQ_WORD_W)
  ) u_seq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (seq_en),
      .i_we   (~init_done | seq_write),
      .i_addr (seq_addr),
      .i_wdata(seq_wdata),
      .o_rdata(seq_rdata)
  );

  // Hold the store write until its half is free
  // The engine never reads one half in two clock cycles in a row, so the write waits one clock
  // cycle at most and the next report finds the register empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_pending_r <= 1'b0;
    end else if (seq_write) begin
      store_pending_r <= 1'b1;
    end else if (store_write) begin
      store_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_write) begin
      store_index_r <= rmw_index_r;
      store_entry_r <= '{seq: seq_next, occupancy: rmw_units_r};
    end
  end

  assign store_blocked = i_eng_rd_en & (i_eng_rd_index[0] == store_index_r[0]);
  assign store_write   = store_pending_r & ~store_blocked;

  // Drive the two halves, engine reads first
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign engine_read_hit[h]  = i_eng_rd_en & (i_eng_rd_index[0] == 1'(h));
    assign intake_write_hit[h] = store_write & (store_index_r[0] == 1'(h));

    always_comb begin
      store_en[h] = ~init_done | engine_read_hit[h] | intake_write_hit[h];
      store_we[h] = ~init_done | intake_write_hit[h];
      store_wdata[h] = init_done ? store_entry_r : '0;
      if (!init_done) begin
        store_addr[h] = init_row;
      end else if (intake_write_hit[h]) begin
        store_addr[h] = store_index_r[LIDX_W-1:1];
      end else begin
        store_addr[h] = i_eng_rd_index[LIDX_W-1:1];
      end
    end

    cq_ram_1rw #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(REPORT_W)
    ) u_store (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (store_en[h]),
        .i_we   (store_we[h]),
        .i_addr (store_addr[h]),
        .i_wdata(store_wdata[h]),
        .o_rdata(store_rdata[h])
    );
  end

  // Follow the engine read to its half
  always_ff @(posedge i_clk) begin
    engine_half_r <= {engine_half_r[RAM_LATENCY-2:0], i_eng_rd_index[0]};
  end

  assign o_eng_rd_data = store_rdata[engine_half_r[RAM_LATENCY-1]];
  assign o_crc_error = crc_error_r;
  assign o_unmapped = unmapped_r;

`ifndef SYNTHESIS
  // Reports at most one in three clock cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dbru_valid |=> !i_dbru_valid ##1 !i_dbru_valid);

  // Descriptor lookup held until taken, never refused twice in a row
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acct_lookup_valid && !o_acct_lookup_ready |=> i_acct_lookup_valid && $stable(
      i_acct_lookup_alloc_id
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_acct_lookup_ready |=> o_acct_lookup_ready);

  // Every lookup answered after the fixed latency
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_map_lookup_valid |-> ##MAP_LOOKUP_LATENCY i_map_lookup_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_report |-> i_map_lookup_valid);

  // Sequence read and write never meet, the store write waits one clock cycle at most
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(report_found && seq_write));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_write |-> !store_pending_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_pending_r && store_blocked |=> store_write);

  // Engine reads alternate halves and wait for the sweep
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eng_rd_en |=> !i_eng_rd_en || (i_eng_rd_index[0] != $past(
      i_eng_rd_index[0]
  )));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !i_eng_rd_en);

  // At most one access per half and clock cycle
  for (genvar h = 0; h < HALVES; h++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(engine_read_hit[h] && intake_write_hit[h]));
  end
`endif

endmodule
