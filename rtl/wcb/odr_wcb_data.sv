// Write-combining line data path

module odr_wcb_data
  import odr_pkg::*;
#(
    parameter  int LINES      = 8,
    parameter  int SEQ_W      = 5,
    parameter  bit USE_RAM    = 1'b0,
    parameter  int NEAR_DEPTH = 4,
    localparam int IDX_W      = $clog2(LINES),
    localparam int DATA_DEPTH = 3,
    localparam int DATA_CNT_W = $clog2(DATA_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ring cleared by containment or release, pointers moved to clear_seq
    input logic             clear,
    input logic [SEQ_W-1:0] clear_seq,

    // Ring state
    input logic [SEQ_W-1:0] commit,
    input logic [SEQ_W-1:0] desc_seq,
    input logic             desc_step,
    input logic [LINES-1:0] live,
    input logic             open_valid,
    input logic [SEQ_W-1:0] open_seq,

    // Line leaving staging
    input logic              close_valid,
    input logic              close_committed,
    input logic [LINE_W-1:0] close_data,

    // Pointers
    output logic [SEQ_W-1:0] data_seq,
    output logic             data_step,
    output logic [SEQ_W-1:0] sent,
    output logic             idle,

    // Line data to the transmit side
    output logic              out_valid,
    input  logic              out_ready,
    output logic [LINE_W-1:0] out_data,

    // Steps seen by the checker
    output logic bypass,
    output logic store_read,
    output logic read_pending
);

  localparam int ENTRY_W = SEQ_W + LINE_W;

  logic [IDX_W-1:0] data_slot;
  logic near_push;
  logic near_pop;
  logic store_write;
  logic [IDX_W-1:0] open_slot;
  logic [SEQ_W-1:0] commit_seen;
  logic data_pending;
  logic data_live;
  logic at_open;
  logic at_near;
  logic data_room;
  logic data_skip;
  logic [SEQ_W-1:0] read_seq_q;
  logic [LINE_W-1:0] store_data;

  logic near_valid;
  logic near_ready;
  logic near_follows;
  logic [SEQ_W-1:0] near_seq;
  logic [LINE_W-1:0] near_data;
  logic near_empty;

  logic entry_valid;
  logic entry_in_ready;
  logic [ENTRY_W-1:0] entry_in;
  logic [ENTRY_W-1:0] entry_out;
  logic [DATA_CNT_W-1:0] entry_count;
  logic [SEQ_W-1:0] pop_seq;
  logic data_pop;
  logic data_idle;

  assign data_slot = data_seq[IDX_W-1:0];
  assign open_slot = open_seq[IDX_W-1:0];

  // Register the commit pointer in the RAM build
  // It reaches this unit at the end of a path from the commit stage and steers the store read
  // and the writes of both queues, so a line's data starts a cycle after its commit there.
  if (USE_RAM) begin : g_commit_reg
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        commit_seen <= '0;
      end else if (clear) begin
        commit_seen <= clear_seq;
      end else begin
        commit_seen <= commit;
      end
    end
  end else begin : g_commit_wire
    assign commit_seen = commit;
  end

  // Locate the line under the data pointer
  // The data queue is three deep because its count is registered and a store read lands a cycle
  // after it is issued, so two entries would leave a bubble every third line.
  // Data never passes the descriptor pointer, so a slot is reused only after its descriptor has
  // been copied out.
  assign data_live = live[data_slot];
  assign data_pending = (data_seq != commit_seen) && ((data_seq != desc_seq) || desc_step);
  assign at_open = open_valid && (data_seq == open_seq);
  assign at_near = near_valid && (near_seq == data_seq);
  assign data_room = ((DATA_CNT_W + 1)'(entry_count) + (DATA_CNT_W + 1)'(read_pending)) <
      (DATA_CNT_W + 1)'(DATA_DEPTH);
  assign data_skip = data_pending && !data_live && !at_near;

  // Send a closing line straight from staging
  assign bypass = data_pending && data_live && at_open && close_valid && !read_pending &&
      entry_in_ready;

  // Park a committed closing line in flops
  // A line committed as it closes is taken by the transmit side soon, so it leaves from flops
  // without the store's read cycle. It is parked only directly behind the lines parked before
  // it, so that no older line waits in the store. A store read lands a cycle after it is issued,
  // so every change from parked lines to stored ones costs a cycle of line data.
  assign near_push = close_valid && !bypass && close_committed && live[open_slot] && near_ready &&
      near_follows;
  assign near_pop = data_pending && at_near && (!data_live || (!read_pending && entry_in_ready));
  assign store_write = close_valid && !bypass && !near_push;

  // Read the line under the data pointer
  // The store places a close write in the bank that the read leaves free, so the read never
  // waits for it.
  assign store_read = data_pending && data_live && !at_open && !at_near && data_room;

  assign data_step = data_skip || bypass || store_read || near_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_seq     <= '0;
      read_pending <= 1'b0;
    end else if (clear) begin
      data_seq     <= clear_seq;
      read_pending <= 1'b0;
    end else begin
      data_seq     <= data_seq + SEQ_W'(data_step);
      read_pending <= store_read;
    end
  end

  always_ff @(posedge clk) begin
    if (store_read) begin
      read_seq_q <= data_seq;
    end
  end

  odr_wcb_store #(
      .LINES  (LINES),
      .USE_RAM(USE_RAM)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (store_write),
      .write_slot(open_slot),
      .write_data(close_data),
      .read_en   (store_read),
      .read_slot (data_slot),
      .read_data (store_data)
  );

  // Queue closed lines ahead of the store
  if (USE_RAM) begin : g_near
    logic [$clog2(NEAR_DEPTH+1)-1:0] near_count;

    odr_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(NEAR_DEPTH)
    ) u_near_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (clear),
        .in_valid (near_push),
        .in_ready (near_ready),
        .in_data  ({open_seq, close_data}),
        .out_valid(near_valid),
        .out_ready(near_pop),
        .out_data ({near_seq, near_data}),
        .count    (near_count)
    );

    assign near_empty   = near_count == '0;
    assign near_follows = (open_seq - data_seq) == SEQ_W'(near_count);
  end else begin : g_no_near
    // The flop store reads and writes in one cycle, so it needs no queue ahead of it.
    assign near_ready   = 1'b0;
    assign near_follows = 1'b0;
    assign near_valid   = 1'b0;
    assign near_seq     = '0;
    assign near_data    = '0;
    assign near_empty   = 1'b1;
  end

  // Queue line data for the transmit side
  assign entry_valid = read_pending || bypass || (near_pop && data_live);

  always_comb begin
    if (read_pending) begin
      entry_in = {read_seq_q, store_data};
    end else if (bypass) begin
      entry_in = {open_seq, close_data};
    end else begin
      entry_in = {near_seq, near_data};
    end
  end

  odr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (entry_valid),
      .in_ready (entry_in_ready),
      .in_data  (entry_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (entry_out),
      .count    (entry_count)
  );

  assign {pop_seq, out_data} = entry_out;

  // Advance sent as the transmit side takes data
  // With nothing queued or in flight, every line below the data pointer has been taken or was
  // dead, so sent catches up in one step.
  assign data_pop = out_valid && out_ready;
  assign data_idle = (entry_count == '0) && !read_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else if (clear) begin
      sent <= clear_seq;
    end else if (data_pop) begin
      sent <= pop_seq + 1'b1;
    end else if (data_idle) begin
      sent <= data_seq;
    end
  end

  assign idle = data_idle && near_empty;

endmodule
