// Doorbell supersede table

module odr_wcb_doorbell
  import odr_pkg::*;
#(
    parameter int SEQ_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Lookup of the beat being accepted
    input  logic [DB_IDX_W-1:0] read_index,
    output logic                read_valid,
    output logic [   SEQ_W-1:0] read_seq,

    // Placement of a full-cover write
    input logic                write_en,
    input logic [DB_IDX_W-1:0] write_index,
    input logic [   SEQ_W-1:0] write_seq,

    // Lines freed at the head, free_count lines from free_start
    input logic [SEQ_W-1:0] free_start,
    input logic [SEQ_W-1:0] free_count
);

  logic [DB_MAX-1:0] entry_valid_q;
  logic [SEQ_W-1:0] entry_seq_q[DB_MAX];
  logic [DB_MAX-1:0] entry_freed;

  // Read with the placement of the same cycle forwarded
  always_comb begin
    if (write_en && (write_index == read_index)) begin
      read_valid = 1'b1;
      read_seq   = write_seq;
    end else begin
      read_valid = entry_valid_q[read_index];
      read_seq   = entry_seq_q[read_index];
    end
  end

  // Find entries whose line is being freed
  always_comb begin
    for (int entry = 0; entry < DB_MAX; entry++) begin
      logic [SEQ_W-1:0] offset;
      offset = entry_seq_q[entry] - free_start;
      entry_freed[entry] = offset < free_count;
    end
  end

  // Update valid bits
  // A placed line is never the one being freed, so the write and the invalidation never meet on
  // one entry with the same sequence.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_valid_q <= '0;
    end else begin
      for (int entry = 0; entry < DB_MAX; entry++) begin
        if (write_en && (write_index == DB_IDX_W'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
        end else if (entry_freed[entry]) begin
          entry_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Write line sequences
  always_ff @(posedge clk) begin
    if (write_en) begin
      entry_seq_q[write_index] <= write_seq;
    end
  end

endmodule
