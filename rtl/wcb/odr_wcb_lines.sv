// Write-combining line table

module odr_wcb_lines
  import odr_pkg::*;
#(
    parameter  int WCB_LINES = 8,
    parameter  int TIME_W    = 17,
    localparam int IDX_W     = $clog2(WCB_LINES)
) (
    input logic clk,
    input logic rst_n,

    // Cycle count, restarted on release
    input  logic              release_pulse,
    output logic [TIME_W-1:0] now,

    // Beat being placed
    input logic                   line_open,
    input logic                   line_merge,
    input logic [      IDX_W-1:0] tail_slot,
    input logic [      IDX_W-1:0] open_slot,
    input logic [LINE_ADDR_W-1:0] beat_line,
    input logic [     DATA_W-1:0] beat_data,
    input logic [ LINE_BYTES-1:0] beat_be,
    input logic                   beat_db,
    input logic [     TIME_W-1:0] place_deadline,

    // Supersede of an older line
    input logic              supersede,
    input logic [ IDX_W-1:0] target_slot,
    input logic              inherit,
    input logic [TIME_W-1:0] victim_deadline,

    // Line state
    output logic [LINE_ADDR_W-1:0] line_addr    [WCB_LINES],
    output logic [ LINE_BYTES-1:0] line_be      [WCB_LINES],
    output logic [  WCB_LINES-1:0] line_db,
    output logic [  WCB_LINES-1:0] line_live,
    output logic [     TIME_W-1:0] line_deadline[WCB_LINES],
    output logic [  WCB_LINES-1:0] line_reached,
    output logic [     LINE_W-1:0] staging
);

  logic [LINE_BYTES-1:0] line_be_next  [WCB_LINES];
  logic [ WCB_LINES-1:0] line_be_write;
  logic [ WCB_LINES-1:0] line_in_range;
  logic [ WCB_LINES-1:0] reached_q;

  // Count cycles
  always_ff @(posedge clk) begin
    if (!rst_n || release_pulse) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Compare every deadline with the cycle count
  // A deadline is at most 2^16 - 1 cycles ahead, so the sign of the 17-bit difference tells
  // whether it has been reached. The count is kept here with the deadlines, so that the compare
  // runs from flops.
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [TIME_W-1:0] elapsed;
      elapsed = now - line_deadline[slot];
      line_in_range[slot] = !elapsed[TIME_W-1];
    end
  end

  // Keep a reached deadline until the slot opens again
  // A line held under a multi-beat write can pass its deadline by 2^16 cycles or more, where the
  // sign of the difference turns back, so the compare alone would let it merge and be superseded.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      if (!rst_n || release_pulse || (line_open && (tail_slot == IDX_W'(slot)))) begin
        reached_q[slot] <= 1'b0;
      end else if (line_in_range[slot]) begin
        reached_q[slot] <= 1'b1;
      end
    end
  end

  assign line_reached = line_in_range | reached_q;

  // Work out byte enables
  // The clear is applied before the beat's own bytes, because the superseding write may be
  // merged into the line that it clears.
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic clear;
      logic open;
      logic merge;
      clear = supersede && (target_slot == IDX_W'(slot));
      open = line_open && (tail_slot == IDX_W'(slot));
      merge = line_merge && (open_slot == IDX_W'(slot));
      line_be_next[slot] = clear ? (line_be[slot] & ~beat_be) : line_be[slot];
      if (open) begin
        line_be_next[slot] = beat_be;
      end else if (merge) begin
        line_be_next[slot] = line_be_next[slot] | beat_be;
      end
      line_be_write[slot] = clear || open || merge;
    end
  end

  // Write line state
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      if (line_be_write[slot]) begin
        line_be[slot]   <= line_be_next[slot];
        line_live[slot] <= |line_be_next[slot];
      end
      if (line_open && (tail_slot == IDX_W'(slot))) begin
        line_addr[slot]     <= beat_line;
        line_db[slot]       <= beat_db;
        line_deadline[slot] <= place_deadline;
      end else if (line_merge && (open_slot == IDX_W'(slot))) begin
        line_db[slot] <= line_db[slot] | beat_db;
        if (inherit) begin
          line_deadline[slot] <= victim_deadline;
        end
      end
    end
  end

  // Merge bytes into staging
  // Bytes that the new line does not enable are cleared, so no data of an older line leaves
  // with it.
  always_ff @(posedge clk) begin
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      if ((line_open || line_merge) && beat_be[byte_idx]) begin
        staging[byte_idx*8+:8] <= beat_data[(byte_idx%STRB_W)*8+:8];
      end else if (line_open) begin
        staging[byte_idx*8+:8] <= '0;
      end
    end
  end

endmodule
