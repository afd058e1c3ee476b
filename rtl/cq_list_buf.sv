// List buffer

module cq_list_buf
  import cq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_sync,
    input logic [FRAME_NUM_W-1:0] i_sync_frame,
    input logic                   i_sync_requested,
    input logic                   i_sync_enabled,

    input logic                         i_wr_start,
    input logic       [FRAME_NUM_W-1:0] i_wr_frame,
    input logic                         i_wr_en,
    input logic       [     SLOT_W-1:0] i_wr_slot,
    input cq_record_t                   i_wr_data,
    input logic                         i_wr_done,
    input logic       [    COUNT_W-1:0] i_wr_count,

    output logic              o_valid,
    output logic [BEAT_W-1:0] o_data,
    output logic              o_last,
    input  logic              i_ready,

    output logic o_miss,
    output logic o_overrun
);

  localparam int RECORD_W = ALLOC_ID_W + 2 * UNIT_W + 2 + PROFILE_W;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Bank bookkeeping
  logic [1:0] ready_r;
  logic [1:0][FRAME_NUM_W-1:0] bank_frame_r;
  logic [1:0][COUNT_W-1:0] bank_count_r;
  logic fill_bank_r;
  logic [FRAME_NUM_W-1:0] fill_frame_r;
  logic [FRAME_NUM_W-1:0] expected_frame_r;

  // Stream state
  logic streaming_r;
  logic stream_bank_r;
  logic [COUNT_W-1:0] stream_count_r;
  logic [COUNT_W-1:0] read_slot_r;
  logic [1:0] in_flight_r;
  logic [1:0] last_flight_r;

  logic done_now;
  logic [1:0] match;
  logic start_stream;
  logic start_bank;
  logic [COUNT_W-1:0] start_count;
  logic send_missed;
  logic read_issue;
  logic read_last;

  logic out_push;
  logic [BEAT_W:0] out_data;
  logic out_full;
  logic out_pop;
  logic [BEAT_W:0] out_head;
  logic out_empty;
  logic [OUT_COUNT_W-1:0] out_count;

  logic [1:0][RECORD_W-1:0] bank_rdata;
  cq_record_t read_record;
  cq_header_t header;

  // Find the list due at this sync
  assign done_now = i_wr_done && (fill_frame_r == i_sync_frame);
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      match[b] = ready_r[b] && (bank_frame_r[b] == i_sync_frame);
    end
  end

  always_comb begin
    start_stream = 1'b0;
    start_bank   = fill_bank_r;
    start_count  = i_wr_count;
    send_missed  = 1'b0;
    if (i_sync && i_sync_enabled && !streaming_r) begin
      if (done_now) begin
        start_stream = 1'b1;
      end else if (match[0] || match[1]) begin
        start_stream = 1'b1;
        start_bank   = match[1];
        start_count  = bank_count_r[match[1]];
      end else begin
        send_missed = 1'b1;
      end
    end
  end

  // Track filling and ready banks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
      bank_frame_r <= '0;
      bank_count_r <= '0;
      fill_bank_r <= 1'b0;
      fill_frame_r <= '0;
      expected_frame_r <= '0;
    end else begin
      if (i_sync) begin
        expected_frame_r <= i_sync_frame + 1'b1;
        ready_r <= '0;
      end

      // Keep a finished list only for a sync still to come
      if (i_wr_done && !(i_sync && done_now) && (fill_frame_r == (i_sync ? i_sync_frame + 1'b1 :
          expected_frame_r))) begin
        ready_r[fill_bank_r] <= 1'b1;
        bank_frame_r[fill_bank_r] <= fill_frame_r;
        bank_count_r[fill_bank_r] <= i_wr_count;
      end

      if (i_wr_start) begin
        fill_bank_r <= ~stream_bank_r;
        fill_frame_r <= i_wr_frame;
        ready_r[~stream_bank_r] <= 1'b0;
      end
    end
  end

  // Issue reads of the streaming bank while the output queue has room
  assign read_issue = streaming_r && (read_slot_r != stream_count_r) &&
      ((OUT_COUNT_W + 2)'(out_count) + (OUT_COUNT_W + 2)'(in_flight_r[0]) +
       (OUT_COUNT_W + 2)'(in_flight_r[1]) < (OUT_COUNT_W + 2)'(OUT_DEPTH));
  assign read_last = read_slot_r == stream_count_r - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      streaming_r <= 1'b0;
      stream_bank_r <= 1'b0;
      stream_count_r <= '0;
      read_slot_r <= '0;
      in_flight_r <= '0;
      last_flight_r <= '0;
    end else begin
      in_flight_r   <= {in_flight_r[0], read_issue};
      last_flight_r <= {last_flight_r[0], read_issue && read_last};
      if (read_issue) begin
        read_slot_r <= read_slot_r + 1'b1;
      end
      if (start_stream || send_missed) begin
        streaming_r <= 1'b1;
        read_slot_r <= '0;
        stream_count_r <= start_stream ? start_count : '0;
        if (start_stream) begin
          stream_bank_r <= start_bank;
        end
      end else if (out_pop && out_head[BEAT_W]) begin
        streaming_r <= 1'b0;
      end
    end
  end

  // Bank RAMs, one filling and one streaming
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic access;
    logic write;
    logic [SLOT_W-1:0] address;

    assign write   = i_wr_en && (fill_bank_r == 1'(b));
    assign access  = write || (read_issue && (stream_bank_r == 1'(b)));
    assign address = write ? i_wr_slot : read_slot_r[SLOT_W-1:0];

    cq_ram_1rw #(
        .DEPTH(RECORDS_PER_FRAME),
        .WIDTH(RECORD_W)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_en(access),
        .i_we(write),
        .i_addr(address),
        .i_wdata({
          i_wr_data.profile,
          i_wr_data.ploam,
          i_wr_data.dbru,
          i_wr_data.size,
          i_wr_data.start,
          i_wr_data.alloc_id
        }),
        .o_rdata(bank_rdata[b])
    );
  end

  // Output queue of header and record beats
  always_comb begin
    header = '0;
    header.frame = i_sync_frame;
    header.count = start_stream ? start_count : '0;
    header.missed = send_missed;

    read_record = '0;
    {read_record.profile, read_record.ploam, read_record.dbru, read_record.size, read_record.start,
     read_record.alloc_id} = bank_rdata[stream_bank_r];

    out_push = 1'b0;
    out_data = '0;
    if (start_stream || send_missed) begin
      out_push = 1'b1;
      out_data = {send_missed || (start_count == '0), BEAT_W'(header)};
    end else if (in_flight_r[1]) begin
      out_push = 1'b1;
      out_data = {last_flight_r[1], BEAT_W'(read_record)};
    end
  end

  cq_fifo #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (out_data),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_valid = !out_empty;
  assign o_data = out_head[BEAT_W-1:0];
  assign o_last = o_valid && out_head[BEAT_W];
  assign out_pop = o_valid && i_ready;

  assign o_miss = send_missed && i_sync_requested;
  assign o_overrun = i_sync && i_sync_enabled && streaming_r;

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full);
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_last
  ));
  a_no_fill_while_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en && streaming_r |-> fill_bank_r != stream_bank_r);
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_done |-> i_wr_count <= COUNT_W'(RECORDS_PER_FRAME));
`endif

endmodule
