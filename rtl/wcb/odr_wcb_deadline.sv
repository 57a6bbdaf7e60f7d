// Write-combining deadline scan

module odr_wcb_deadline #(
    parameter  int LINES  = 8,
    parameter  int SEQ_W  = 5,
    parameter  int TIME_W = 17,
    parameter  int LEAD   = 3,
    localparam int IDX_W  = $clog2(LINES)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic [TIME_W-1:0] deadline    [LINES],
    input  logic [ SEQ_W-1:0] commit,
    input  logic [ SEQ_W-1:0] tail,
    input  logic              line_open,
    input  logic              write_open,
    input  logic [ SEQ_W-1:0] write_start,
    output logic              expire_valid,
    output logic [ SEQ_W-1:0] expire_seq
);

  logic [TIME_W-1:0] ahead_q;
  logic [ LINES-1:0] in_range;
  logic [ LINES-1:0] due_q;
  logic [ LINES-1:0] due;
  logic [ LINES-1:0] uncommitted;
  logic [ LINES-1:0] arriving;
  logic [ SEQ_W-1:0] write_offset;
  logic [ LINES-1:0] expired_q;
  logic [ LINES-1:0] pending;
  logic [ LINES-1:0] ordered;
  logic [ SEQ_W-1:0] uncommitted_count;
  logic [ IDX_W-1:0] commit_slot;
  logic [ IDX_W-1:0] youngest;
  logic              found;

  assign uncommitted_count = tail - commit;
  assign commit_slot = commit[IDX_W-1:0];
  assign write_offset = write_start - commit;

  // Mark uncommitted lines and those of a write still arriving
  always_comb begin
    for (int slot = 0; slot < LINES; slot++) begin
      logic [IDX_W-1:0] offset;
      offset = IDX_W'(slot) - commit_slot;
      uncommitted[slot] = SEQ_W'(offset) < uncommitted_count;
      arriving[slot] = write_open && (SEQ_W'(offset) >= write_offset);
    end
  end

  // Count cycles ahead of now for the scan
  // The flags, the commit target and the commit pointer are three registers deep, so the scan
  // compares each deadline with a count that runs LEAD cycles ahead. The commit pointer then
  // moves in the cycle in which the line reaches its deadline. The count resets with now.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ahead_q <= TIME_W'(LEAD);
    end else begin
      ahead_q <= ahead_q + 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < LINES; slot++) begin
      logic [TIME_W-1:0] elapsed;
      elapsed = ahead_q - deadline[slot];
      in_range[slot] = !elapsed[TIME_W-1];
    end
  end

  // Keep a line due until its slot opens again
  // A line held under a multi-beat write can pass its deadline by more than the compare's range,
  // and it must still be committed once the write's last beat is placed. The slot that opens is
  // the one at the tail.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < LINES; slot++) begin
      if (!rst_n || clear || (line_open && (tail[IDX_W-1:0] == IDX_W'(slot)))) begin
        due_q[slot] <= 1'b0;
      end else if (in_range[slot]) begin
        due_q[slot] <= 1'b1;
      end
    end
  end

  assign due = in_range | due_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expired_q <= '0;
    end else begin
      expired_q <= uncommitted & due & ~arriving;
    end
  end

  // Drop flags of lines committed since the compare
  assign pending = expired_q & uncommitted;

  // Rotate so that bit 0 is the oldest uncommitted line
  always_comb begin
    for (int offset = 0; offset < LINES; offset++) begin
      ordered[offset] = pending[IDX_W'(offset)+commit_slot];
    end
  end

  // Find the youngest expired line
  always_comb begin
    found = 1'b0;
    youngest = '0;
    for (int offset = 0; offset < LINES; offset++) begin
      if (ordered[offset]) begin
        found = 1'b1;
        youngest = IDX_W'(offset);
      end
    end
  end

  // Register the commit target
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expire_valid <= 1'b0;
      expire_seq   <= '0;
    end else begin
      expire_valid <= found;
      expire_seq   <= commit + SEQ_W'(youngest) + 1'b1;
    end
  end

endmodule
