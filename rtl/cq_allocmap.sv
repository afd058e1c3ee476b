// Two-choice hashed alloc-ID map

module cq_allocmap
  import cq_pkg::*;
#(
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ID_W = 14
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    output logic                         o_init_done,
    input  logic                         i_lookup_valid,
    input  logic           [   ID_W-1:0] i_lookup_alloc_id,
    output logic                         o_lookup_valid,
    output logic                         o_lookup_found,
    output logic           [LOCAL_W-1:0] o_lookup_index,
    input  logic                         i_update_req,
    input  cq_map_op_e                   i_update_op,
    input  logic           [   ID_W-1:0] i_update_alloc_id,
    input  logic           [LOCAL_W-1:0] i_update_index,
    output logic                         o_update_done,
    output cq_map_status_e               o_update_status,
    output logic           [LOCAL_W-1:0] o_update_index
);

  localparam int WAYS = 4;
  localparam int BUCKETS = TCONTS_PER_PORT / WAYS;
  localparam int BUCKET_W = $clog2(BUCKETS);
  localparam int LIDX_W = $clog2(TCONTS_PER_PORT);
  localparam int STASH_DEPTH = 8;
  localparam int HALVES = 2;
  localparam int FREE_W = $clog2(WAYS + 1);
  localparam logic [BUCKET_W-1:0] LAST_BUCKET = BUCKET_W'(BUCKETS - 1);

  typedef struct packed {
    logic              valid;
    logic [ID_W-1:0]   alloc_id;
    logic [LIDX_W-1:0] index;
  } way_t;

  typedef way_t [WAYS-1:0] bucket_t;

  localparam int BUCKET_BITS = $bits(bucket_t);

  typedef enum logic [2:0] {
    UPDATE_IDLE,
    UPDATE_READ,
    UPDATE_WAIT,
    UPDATE_CAPTURE,
    UPDATE_DECIDE,
    UPDATE_WRITE,
    UPDATE_DONE
  } update_state_e;

  // Init sweep
  logic init_done_r;
  logic [BUCKET_W-1:0] init_bucket_r;

  // Lookup pipeline
  logic [BUCKET_W-1:0] lookup_bucket[HALVES];
  logic lookup_read;
  logic [RAM_LATENCY-1:0] lookup_valid_r;
  logic [RAM_LATENCY-1:0] lookup_live_r;
  logic [ID_W-1:0] lookup_id_r[RAM_LATENCY];
  logic [WAYS-1:0] lookup_match[HALVES];
  logic [STASH_DEPTH-1:0] lookup_stash_match;
  logic lookup_found;
  logic [LIDX_W-1:0] lookup_index;
  logic lookup_valid_out_r;
  logic lookup_found_r;
  logic [LIDX_W-1:0] lookup_index_r;

  // RAM halves
  logic ram_en[HALVES];
  logic ram_we[HALVES];
  logic [BUCKET_W-1:0] ram_addr[HALVES];
  logic [BUCKET_BITS-1:0] ram_wdata[HALVES];
  logic [BUCKET_BITS-1:0] ram_rdata[HALVES];
  bucket_t ram_bucket[HALVES];

  // Stash
  logic [STASH_DEPTH-1:0] stash_valid_r;
  logic [ID_W-1:0] stash_id_r[STASH_DEPTH];
  logic [LIDX_W-1:0] stash_index_r[STASH_DEPTH];

  // Update sequencer
  update_state_e update_state_r;
  update_state_e update_state_nxt;
  cq_map_op_e update_op_r;
  logic [ID_W-1:0] update_id_r;
  logic [LIDX_W-1:0] update_index_r;
  logic [BUCKET_W-1:0] update_hash[HALVES];
  bucket_t update_bucket_r[HALVES];
  logic update_read;
  logic update_write_ram;
  logic [WAYS-1:0] update_match[HALVES];
  logic [STASH_DEPTH-1:0] update_stash_match;
  logic [WAYS-1:0] way_free[HALVES];
  logic [FREE_W-1:0] free_count[HALVES];
  logic [STASH_DEPTH-1:0] stash_free;
  logic found_any;
  logic [LIDX_W-1:0] found_index;
  logic [WAYS-1:0] first_free[HALVES];
  logic [STASH_DEPTH-1:0] first_stash_free;
  logic [WAYS-1:0] delete_way[HALVES];

  // Decision registers
  cq_map_status_e decide_status;
  logic [LIDX_W-1:0] decide_index;
  logic decide_ram;
  logic decide_half;
  bucket_t decide_word;
  logic [STASH_DEPTH-1:0] decide_stash_select;
  way_t decide_stash_entry;
  cq_map_status_e status_r;
  logic [LIDX_W-1:0] status_index_r;
  logic write_ram_r;
  logic write_half_r;
  bucket_t write_word_r;
  logic [STASH_DEPTH-1:0] write_stash_select_r;
  way_t write_stash_entry_r;

  // Sweep the buckets once after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r   <= 1'b0;
      init_bucket_r <= '0;
    end else if (!init_done_r) begin
      init_bucket_r <= init_bucket_r + 1'b1;
      if (init_bucket_r == LAST_BUCKET) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // Hash the lookup and update alloc-IDs
  cq_alloc_hash #(
      .ID_W(ID_W),
      .BUCKET_W(BUCKET_W)
  ) u_lookup_hash (
      .i_alloc_id(i_lookup_alloc_id),
      .o_bucket0 (lookup_bucket[0]),
      .o_bucket1 (lookup_bucket[1])
  );

  cq_alloc_hash #(
      .ID_W(ID_W),
      .BUCKET_W(BUCKET_W)
  ) u_update_hash (
      .i_alloc_id(update_id_r),
      .o_bucket0 (update_hash[0]),
      .o_bucket1 (update_hash[1])
  );

  // Arbitrate the RAM halves
  // A lookup always wins, so an update reads and writes only in idle clock cycles.
  assign lookup_read = i_lookup_valid & init_done_r;
  assign update_read = (update_state_r == UPDATE_READ) & ~i_lookup_valid;
  assign update_write_ram = (update_state_r == UPDATE_WRITE) & write_ram_r & ~i_lookup_valid;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    logic write_here;

    assign write_here = update_write_ram & (write_half_r == 1'(h));

    always_comb begin
      ram_en[h] = ~init_done_r | lookup_read | update_read | write_here;
      ram_we[h] = ~init_done_r | write_here;
      ram_wdata[h] = init_done_r ? write_word_r : '0;
      if (!init_done_r) begin
        ram_addr[h] = init_bucket_r;
      end else if (lookup_read) begin
        ram_addr[h] = lookup_bucket[h];
      end else begin
        ram_addr[h] = update_hash[h];
      end
    end

    cq_ram_1rw #(
        .DEPTH(BUCKETS),
        .WIDTH(BUCKET_BITS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (ram_en[h]),
        .i_we   (ram_we[h]),
        .i_addr (ram_addr[h]),
        .i_wdata(ram_wdata[h]),
        .o_rdata(ram_rdata[h])
    );

    assign ram_bucket[h] = bucket_t'(ram_rdata[h]);

    // Compare the lookup with every way
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign lookup_match[h][w] = ram_bucket[h][w].valid & lookup_live_r[RAM_LATENCY-1] &
          (ram_bucket[h][w].alloc_id == lookup_id_r[RAM_LATENCY-1]);
      assign update_match[h][w] = update_bucket_r[h][w].valid &
          (update_bucket_r[h][w].alloc_id == update_id_r);
      assign way_free[h][w] = ~update_bucket_r[h][w].valid;
    end

    // Count and pick the free ways
    always_comb begin
      free_count[h] = '0;
      for (int w = 0; w < WAYS; w++) begin
        free_count[h] = free_count[h] + FREE_W'(way_free[h][w]);
      end
    end

    assign first_free[h] = way_free[h] & (~way_free[h] + 1'b1);
    assign delete_way[h] = update_match[h];
  end

  // Carry the lookup to the RAM data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= '0;
      lookup_live_r  <= '0;
    end else begin
      lookup_valid_r <= {lookup_valid_r[RAM_LATENCY-2:0], i_lookup_valid};
      lookup_live_r  <= {lookup_live_r[RAM_LATENCY-2:0], lookup_read};
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_id_r[0] <= i_lookup_alloc_id;
    for (int stage = 1; stage < RAM_LATENCY; stage++) begin
      lookup_id_r[stage] <= lookup_id_r[stage-1];
    end
  end

  // Compare the lookup with the stash
  for (genvar s = 0; s < STASH_DEPTH; s++) begin : g_stash
    assign lookup_stash_match[s] = stash_valid_r[s] & lookup_live_r[RAM_LATENCY-1] &
        (stash_id_r[s] == lookup_id_r[RAM_LATENCY-1]);
    assign update_stash_match[s] = stash_valid_r[s] & (stash_id_r[s] == update_id_r);
  end

  assign stash_free = ~stash_valid_r;
  assign first_stash_free = stash_free & (~stash_free + 1'b1);

  // Select the matching index
  always_comb begin
    lookup_found = (|lookup_match[0]) | (|lookup_match[1]) | (|lookup_stash_match);
    lookup_index = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int w = 0; w < WAYS; w++) begin
        lookup_index = lookup_index | ({LIDX_W{lookup_match[h][w]}} & ram_bucket[h][w].index);
      end
    end
    for (int s = 0; s < STASH_DEPTH; s++) begin
      lookup_index = lookup_index | ({LIDX_W{lookup_stash_match[s]}} & stash_index_r[s]);
    end
  end

  // Register the lookup answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_out_r <= 1'b0;
      lookup_found_r <= 1'b0;
    end else begin
      lookup_valid_out_r <= lookup_valid_r[RAM_LATENCY-1];
      lookup_found_r <= lookup_found;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_index_r <= lookup_index;
  end

  assign o_lookup_valid = lookup_valid_out_r;
  assign o_lookup_found = lookup_found_r;
  assign o_lookup_index = LOCAL_W'(lookup_index_r);

  // Step the update sequencer
  always_comb begin
    update_state_nxt = update_state_r;
    case (update_state_r)
      UPDATE_IDLE: begin
        if (i_update_req && init_done_r) begin
          update_state_nxt = UPDATE_READ;
        end
      end
      UPDATE_READ: begin
        if (!i_lookup_valid) begin
          update_state_nxt = UPDATE_WAIT;
        end
      end
      UPDATE_WAIT: update_state_nxt = UPDATE_CAPTURE;
      UPDATE_CAPTURE: update_state_nxt = UPDATE_DECIDE;
      UPDATE_DECIDE: update_state_nxt = UPDATE_WRITE;
      UPDATE_WRITE: begin
        if (!write_ram_r || !i_lookup_valid) begin
          update_state_nxt = UPDATE_DONE;
        end
      end
      default: update_state_nxt = UPDATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_state_r <= UPDATE_IDLE;
    end else begin
      update_state_r <= update_state_nxt;
    end
  end

  // Latch the request
  always_ff @(posedge i_clk) begin
    if (update_state_r == UPDATE_IDLE) begin
      update_op_r <= i_update_op;
      update_id_r <= i_update_alloc_id;
      update_index_r <= LIDX_W'(i_update_index);
    end
  end

  // Capture both buckets
  always_ff @(posedge i_clk) begin
    if (update_state_r == UPDATE_CAPTURE) begin
      update_bucket_r[0] <= ram_bucket[0];
      update_bucket_r[1] <= ram_bucket[1];
    end
  end

  // Find the alloc-ID in the buckets and the stash
  always_comb begin
    found_any   = (|update_match[0]) | (|update_match[1]) | (|update_stash_match);
    found_index = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int w = 0; w < WAYS; w++) begin
        found_index = found_index | ({LIDX_W{update_match[h][w]}} & update_bucket_r[h][w].index);
      end
    end
    for (int s = 0; s < STASH_DEPTH; s++) begin
      found_index = found_index | ({LIDX_W{update_stash_match[s]}} & stash_index_r[s]);
    end
  end

  // Decide the outcome and the single write
  always_comb begin
    decide_status = MAP_OK;
    decide_index = found_index;
    decide_ram = 1'b0;
    decide_half = 1'b0;
    decide_word = update_bucket_r[0];
    decide_stash_select = '0;
    decide_stash_entry = '{valid: 1'b1, alloc_id: update_id_r, index: update_index_r};
    case (update_op_r)
      MAP_INSERT: begin
        decide_index = update_index_r;
        if (found_any) begin
          decide_status = MAP_DUPLICATE;
          decide_index  = found_index;
        end else if (|way_free[0] || |way_free[1]) begin
          decide_ram  = 1'b1;
          decide_half = free_count[1] > free_count[0];
          decide_word = update_bucket_r[decide_half];
          for (int w = 0; w < WAYS; w++) begin
            if (first_free[decide_half][w]) begin
              decide_word[w] = decide_stash_entry;
            end
          end
        end else if (|stash_free) begin
          decide_stash_select = first_stash_free;
        end else begin
          decide_status = MAP_FULL;
        end
      end
      MAP_DELETE: begin
        decide_stash_entry = '0;
        if (|update_match[0] || |update_match[1]) begin
          decide_ram  = 1'b1;
          decide_half = ~|update_match[0];
          decide_word = update_bucket_r[decide_half];
          for (int w = 0; w < WAYS; w++) begin
            if (delete_way[decide_half][w]) begin
              decide_word[w] = '0;
            end
          end
        end else if (|update_stash_match) begin
          decide_stash_select = update_stash_match;
        end else begin
          decide_status = MAP_NOT_FOUND;
        end
      end
      default: begin
        if (!found_any) begin
          decide_status = MAP_NOT_FOUND;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ram_r <= 1'b0;
      write_stash_select_r <= '0;
      status_r <= MAP_OK;
    end else if (update_state_r == UPDATE_DECIDE) begin
      write_ram_r <= decide_ram;
      write_stash_select_r <= decide_stash_select;
      status_r <= decide_status;
    end else if (update_state_r == UPDATE_DONE) begin
      write_ram_r <= 1'b0;
      write_stash_select_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_state_r == UPDATE_DECIDE) begin
      write_half_r <= decide_half;
      write_word_r <= decide_word;
      write_stash_entry_r <= decide_stash_entry;
      status_index_r <= decide_index;
    end
  end

  // Write the stash
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_valid_r <= '0;
    end else if (update_state_r == UPDATE_WRITE) begin
      for (int s = 0; s < STASH_DEPTH; s++) begin
        if (write_stash_select_r[s]) begin
          stash_valid_r[s] <= write_stash_entry_r.valid;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_state_r == UPDATE_WRITE) begin
      for (int s = 0; s < STASH_DEPTH; s++) begin
        if (write_stash_select_r[s]) begin
          stash_id_r[s] <= write_stash_entry_r.alloc_id;
          stash_index_r[s] <= write_stash_entry_r.index;
        end
      end
    end
  end

  assign o_update_done   = update_state_r == UPDATE_DONE;
  assign o_update_status = status_r;
  assign o_update_index  = LOCAL_W'(status_index_r);

`ifndef SYNTHESIS
  // Request held until done
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_update_req && !o_update_done |=> i_update_req);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_update_done |-> i_update_req);

  // Fixed lookup latency
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lookup_valid |-> ##MAP_LOOKUP_LATENCY o_lookup_valid);

  // An alloc-ID is mapped at most once
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {lookup_match[0], lookup_match[1], lookup_stash_match}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_state_r == UPDATE_DECIDE |->
      $onehot0(
      {update_match[0], update_match[1], update_stash_match}
  ));

  // Stash writes touch one entry
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_stash_select_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_ram_r && (|write_stash_select_r)));

  // No RAM write beside a lookup
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_write_ram |-> !lookup_read);

  // Insert index within the port
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_update_req && i_update_op == MAP_INSERT |->
      {1'b0, i_update_index} < (LOCAL_W + 1)'(TCONTS_PER_PORT));
`endif

endmodule
